`include "unit_check.svh"

module cluster_bench
  import cct_pkg::*;
#(
    parameter bit    SmallBuild = 1'b0,
    parameter string Name       = "large"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned cycle,
    input  string       outdir,
    output logic        done
);

  localparam cct_cfg_t Cfg = SmallBuild ? CfgSmall : CfgLarge;
  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned MaxEvents = 64;

  // ROW TYPES
  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_label_t [NumEta-1:0] tower;
  } final_row_t;

  // DUT
  logic                                  delay_valid;
  delay_row_t                            delay_row;
  logic                                  final_valid;
  final_row_t                            final_row;
  cct_tag_t                              final_tag;
  logic                                  clusters_valid;
  cct_cluster_entry_t [    MaxSeeds-1:0] clusters;
  logic               [             6:0] cluster_count;
  logic               [FullSumWidth-1:0] total_et;
  logic               [FullSumWidth-1:0] unclustered_et;
  cct_tag_t                              clusters_tag;
  logic                                  flag_valid;
  cct_flag_report_t                      flag;

  cct_cluster #(
      .Cfg        (Cfg),
      .final_row_t(final_row_t),
      .delay_row_t(delay_row_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .delay_valid_i   (delay_valid),
      .delay_row_i     (delay_row),
      .final_valid_i   (final_valid),
      .final_row_i     (final_row),
      .final_tag_i     (final_tag),
      .clusters_valid_o(clusters_valid),
      .clusters_o      (clusters),
      .cluster_count_o (cluster_count),
      .total_et_o      (total_et),
      .unclustered_et_o(unclustered_et),
      .clusters_tag_o  (clusters_tag),
      .flag_valid_o    (flag_valid),
      .flag_o          (flag)
  );

  // VECTORS
  typedef struct {
    int unsigned                              cycle;
    logic                                     is_delay;
    int unsigned                              index;
    int unsigned                              phi;
    logic [NumEta*$bits(cct_tower_t)-1:0]     towers;
    logic [NumEta*$bits(cct_own_label_t)-1:0] owns;
    logic [NumEta*$bits(cct_label_t)-1:0]     labels;
    logic [$bits(cct_tag_t)-1:0]              tag;
  } stim_t;

  typedef struct {
    int unsigned readout_cycle;
    int unsigned deadline;
    int unsigned count;
    longint unsigned total;
    longint unsigned unclustered;
    logic far_drop;
    logic [$bits(cct_tag_t)-1:0] tag;
    string name;
    longint unsigned full_et[MaxSeeds];
    logic [63:0] obj[MaxSeeds];
    logic bound[MaxSeeds];  // weight sum of 1600 or more
    real eta_float[MaxSeeds];  // centroid of exact shares, sixteenths
    real phi_float[MaxSeeds];
  } expect_t;

  stim_t       stim       [        $];
  expect_t     expected   [MaxEvents];
  int unsigned num_events;
  int unsigned end_cycle;

  task automatic load();
    int file;
    int status;
    string kind;
    int unsigned value;
    string path;

    path = {outdir, "/", Name, "/stim.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%s: cannot open %s", Name, path);
    status = $fscanf(file, "N %d %d\n", value, num_events);
    if (status != 2 || value != NumEta) $fatal(1, "%s: stimulus header", Name);
    if (num_events > MaxEvents) $fatal(1, "%s: too many events", Name);
    forever begin
      stim_t item;
      status = $fscanf(file, "%s", kind);
      if (status != 1) $fatal(1, "%s: stimulus ends without E", Name);
      if (kind == "E") begin
        status = $fscanf(file, "%d\n", end_cycle);
        break;
      end else if (kind == "D") begin
        status = $fscanf(file, "%d %d %h %h\n", item.cycle, item.phi, item.towers, item.owns);
        if (status != 4) $fatal(1, "%s: bad delay row", Name);
        item.is_delay = 1'b1;
      end else if (kind == "F") begin
        status = $fscanf(file, "%d %d %d %h %h\n", item.cycle, item.index, item.phi, item.labels,
                         item.tag);
        if (status != 5) $fatal(1, "%s: bad readout row", Name);
        item.is_delay = 1'b0;
      end else begin
        $fatal(1, "%s: unknown stimulus record %s", Name, kind);
      end
      stim.push_back(item);
    end
    $fclose(file);

    path = {outdir, "/", Name, "/expect.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%s: cannot open %s", Name, path);
    for (int event_index = 0; event_index < num_events; event_index++) begin
      int unsigned number;
      status = $fscanf(
          file,
          "X %d %d %d %d %d %d %d %h %s\n",
          number,
          expected[event_index].readout_cycle,
          expected[event_index].deadline,
          expected[event_index].count,
          expected[event_index].total,
          expected[event_index].unclustered,
          value,
          expected[event_index].tag,
          expected[event_index].name
      );
      if (status != 9 || number != event_index) $fatal(1, "%s: bad expect header", Name);
      expected[event_index].far_drop = value[0];
      for (int label = 0; label < MaxSeeds; label++) begin
        int unsigned index;
        int unsigned bound;
        status = $fscanf(
            file,
            "C %d %d %h %d %f %f\n",
            index,
            expected[event_index].full_et[label],
            expected[event_index].obj[label],
            bound,
            expected[event_index].eta_float[label],
            expected[event_index].phi_float[label]
        );
        if (status != 6 || index != label) $fatal(1, "%s: bad expected cluster", Name);
        expected[event_index].bound[label] = bound != 0;
      end
    end
    $fclose(file);
  endtask

  // DRIVE
  // Inputs for cycle n are set at the falling edge before the rising edge that samples them.
  int unsigned next_stim;
  logic        loaded;

  initial begin
    loaded = 1'b0;
    delay_valid = 1'b0;
    final_valid = 1'b0;
    delay_row = '0;
    final_row = '0;
    final_tag = '0;
    next_stim = 0;
    #1;
    load();
    loaded = 1'b1;
    forever begin
      @(negedge clk);
      delay_valid = 1'b0;
      final_valid = 1'b0;
      while (next_stim < stim.size() && stim[next_stim].cycle == cycle) begin
        stim_t item;
        item = stim[next_stim];
        if (item.is_delay) begin
          delay_valid     = 1'b1;
          delay_row.phi   = phi_t'(item.phi);
          delay_row.first = item.phi == 0;
          delay_row.last  = item.phi == NumPhi - 1;
          delay_row.tower = item.towers;
          delay_row.own   = item.owns;
        end else begin
          final_valid     = 1'b1;
          final_row.phi   = phi_t'(item.phi);
          final_row.index = 7'(item.index);
          final_row.first = item.index == 0;
          final_row.last  = item.index == ReadoutRows - 1;
          final_row.tower = item.labels;
          final_tag       = item.tag;
        end
        next_stim++;
      end
      if (next_stim < stim.size() && stim[next_stim].cycle < cycle) begin
        $fatal(1, "%s: stimulus out of order at cycle %0d", Name, cycle);
      end
    end
  end

  // FLOAT CENTROID
  // Distance in sixteenths of a tower, phi taken round the ring
  function automatic real centroid_error(int unsigned value, real target, int unsigned range);
    real difference;
    difference = real'(value) - target;
    if (range != 0) begin
      while (difference > real'(range) / 2.0) difference -= real'(range);
      while (difference < -real'(range) / 2.0) difference += real'(range);
    end
    return (difference < 0.0) ? -difference : difference;
  endfunction

  localparam int unsigned PhiRange = NumPhi * 16;
  localparam real CentroidTarget = 1.0;  // 1/16 tower

  // CHECK
  int unsigned checked;
  int unsigned flags_seen;
  int unsigned max_latency;
  int unsigned float_checked;
  int unsigned float_exempt;  // clusters with a weight sum below 1600
  real         float_worst;

  initial begin
    checked = 0;
    flags_seen = 0;
    max_latency = 0;
    float_checked = 0;
    float_exempt = 0;
    float_worst = 0.0;
    done = 1'b0;
    wait (loaded && rst_n);
    forever begin
      @(negedge clk);
      if (rst_n && flag_valid) begin
        expect_t item;
        if (flags_seen >= num_events) `UNIT_FAIL($sformatf("%s: unexpected flag report", Name));
        item = expected[flags_seen];
        if (cycle < item.readout_cycle || cycle > item.deadline) begin
          `UNIT_FAIL($sformatf("%s: flag report of event %0d at cycle %0d", Name, flags_seen, cycle
                     ));
        end
        if (flag.slot != item.tag[$bits(cct_tag_t)-SeqWidth+:SlotIndexWidth]) begin
          `UNIT_FAIL($sformatf("%s: flag slot %0d for event %0d", Name, flag.slot, flags_seen));
        end
        if (flag.flags.far_drop != item.far_drop || flag.flags.lane_fail != '0 ||
            flag.flags.seed_overflow || flag.flags.unconverged || flag.flags.sat) begin
          `UNIT_FAIL($sformatf(
                     "%s: event %0d (%s) flags %b, far drop expected %b",
                     Name,
                     flags_seen,
                     item.name,
                     flag.flags,
                     item.far_drop
                     ));
        end
        flags_seen++;
      end
      if (rst_n && clusters_valid) begin
        expect_t item;
        int unsigned errors;
        if (checked >= num_events)
          `UNIT_FAIL($sformatf("%s: unexpected clusters at cycle %0d", Name, cycle));
        item   = expected[checked];
        errors = 0;
        if (cycle > item.deadline) begin
          $display("%s: event %0d clusters at cycle %0d, deadline %0d", Name, checked, cycle,
                   item.deadline);
          errors++;
        end
        // The properties' own schedule check must hold them to this deadline or an earlier one.
        if (u_dut.u_props.Budget > item.deadline - item.readout_cycle) begin
          $display("%s: event %0d allows %0d cycles after the first readout row, budget %0d", Name,
                   checked, item.deadline - item.readout_cycle, u_dut.u_props.Budget);
          errors++;
        end
        if (clusters_tag != item.tag) begin
          $display("%s: event %0d tag %h expected %h", Name, checked, clusters_tag, item.tag);
          errors++;
        end
        if (cluster_count != 7'(item.count) || total_et != FullSumWidth'(item.total) ||
            unclustered_et != FullSumWidth'(item.unclustered)) begin
          $display("%s: event %0d count %0d total %0d unclustered %0d, expected %0d %0d %0d", Name,
                   checked, cluster_count, total_et, unclustered_et, item.count, item.total,
                   item.unclustered);
          errors++;
        end
        for (int label = 0; label < MaxSeeds; label++) begin
          if (clusters[label].full_et != FullSumWidth'(item.full_et[label]) ||
              clusters[label].obj != item.obj[label]) begin
            if (errors < 12) begin
              $display("%s: event %0d label %0d got E %0d obj %h expected E %0d obj %h", Name,
                       checked, label, clusters[label].full_et, clusters[label].obj,
                       item.full_et[label], item.obj[label]);
            end
            errors++;
          end
          if (item.bound[label]) begin
            real eta_error;
            real phi_error;
            eta_error = centroid_error(32'(clusters[label].obj.eta16), item.eta_float[label], 0);
            phi_error =
                centroid_error(32'(clusters[label].obj.phi16), item.phi_float[label], PhiRange);
            if (eta_error > CentroidTarget || phi_error > CentroidTarget) begin
              $display("%s: event %0d label %0d centroid (%0d, %0d) float (%.3f, %.3f)", Name,
                       checked, label, clusters[label].obj.eta16, clusters[label].obj.phi16,
                       item.eta_float[label], item.phi_float[label]);
              errors++;
            end
            if (eta_error > float_worst) float_worst = eta_error;
            if (phi_error > float_worst) float_worst = phi_error;
            float_checked++;
          end else if (item.obj[label][63]) begin
            float_exempt++;
          end
        end
        if (errors != 0) begin
          `UNIT_FAIL(
              $sformatf(
              "%s: event %0d (%s) failed with %0d mismatches", Name, checked, item.name, errors));
        end
        if (cycle - item.readout_cycle > max_latency) begin
          max_latency = cycle - item.readout_cycle;
        end
        $display("%s: event %0d (%s) passed, %0d clusters, latency %0d from the first readout row",
                 Name, checked, item.name, item.count, cycle - item.readout_cycle);
        checked++;
      end
      if (loaded && cycle >= end_cycle) begin
        if (checked != num_events || flags_seen != num_events) begin
          `UNIT_FAIL($sformatf(
                     "%s: %0d of %0d events checked, %0d flag reports",
                     Name,
                     checked,
                     num_events,
                     flags_seen
                     ));
        end
        if (!done) begin
          $display("%s: %0d events, longest latency %0d cycles", Name, num_events, max_latency);
          $display(
              "%s: %0d centroids within 1/16 tower of exact shares, largest %.4f tower, %0d %s",
              Name, float_checked, float_worst / 16.0, float_exempt,
              "clusters below 1600 units of weight not compared");
        end
        done = 1'b1;
      end
    end
  end

endmodule
