`include "unit_check.svh"

module jet_bench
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
  localparam int unsigned JetLatencyLimit = 40;  // from the last replay row to the jets

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } replay_row_t;

  // DUT
  logic                                            dut_rst_n;
  logic                                            in_valid;
  replay_row_t                                     in_row;
  cct_tag_t                                        in_tag;
  logic                                            density_valid;
  logic           [       NumEta-1:0][EtWidth-1:0] density;
  logic                                            jets_valid;
  cct_jet_entry_t [      NumJets-1:0]              jets;
  logic           [JetCountWidth-1:0]              jet_count;
  cct_tag_t                                        jets_tag;

  cct_jet #(
      .Cfg     (Cfg),
      .in_row_t(replay_row_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (dut_rst_n),
      .in_valid_i     (in_valid),
      .in_row_i       (in_row),
      .in_tag_i       (in_tag),
      .density_valid_i(density_valid),
      .density_i      (density),
      .jets_valid_o   (jets_valid),
      .jets_o         (jets),
      .jet_count_o    (jet_count),
      .jets_tag_o     (jets_tag)
  );

  // VECTORS
  typedef enum {
    StimDensity,
    StimRow,
    StimReset
  } stim_kind_t;

  typedef struct {
    int unsigned                          cycle;
    stim_kind_t                           kind;
    int unsigned                          index;
    int unsigned                          phi;
    int unsigned                          length;
    logic [$bits(cct_tag_t)-1:0]          tag;
    logic [NumEta*$bits(cct_tower_t)-1:0] towers;
    logic [NumEta*EtWidth-1:0]            density;
  } stim_t;

  typedef struct {
    int unsigned first_row;
    int unsigned count;
    int unsigned candidates;
    logic [$bits(cct_tag_t)-1:0] tag;
    string name;
    int unsigned full_et[NumJets];
    logic [63:0] obj[NumJets];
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
        status = $fscanf(file, "%d %h\n", item.cycle, item.density);
        if (status != 2) $fatal(1, "%s: bad density", Name);
        item.kind = StimDensity;
      end else if (kind == "R") begin
        status = $fscanf(file, "%d %d %d %h %h\n", item.cycle, item.index, item.phi, item.tag,
                         item.towers);
        if (status != 5) $fatal(1, "%s: bad replay row", Name);
        item.kind = StimRow;
      end else if (kind == "Z") begin
        status = $fscanf(file, "%d %d\n", item.cycle, item.length);
        if (status != 2) $fatal(1, "%s: bad reset", Name);
        item.kind = StimReset;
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
      status = $fscanf(
          file,
          "X %d %d %d %h %s\n",
          expected[event_index].first_row,
          expected[event_index].count,
          expected[event_index].candidates,
          expected[event_index].tag,
          expected[event_index].name
      );
      if (status != 5) $fatal(1, "%s: bad expect header", Name);
      for (int slot = 0; slot < NumJets; slot++) begin
        status = $fscanf(file, "J %d %h\n", expected[event_index].full_et[slot],
                         expected[event_index].obj[slot]);
        if (status != 2) $fatal(1, "%s: bad expected jet", Name);
      end
    end
    $fclose(file);
  endtask

  // DRIVE
  // Inputs for cycle n are set at the falling edge before the rising edge that samples them.
  // Idle inputs carry random values, which must not matter.
  int unsigned next_stim;
  int unsigned reset_left;
  logic        loaded;

  initial begin
    loaded = 1'b0;
    in_valid = 1'b0;
    density_valid = 1'b0;
    reset_left = 0;
    next_stim = 0;
    #1;
    load();
    loaded = 1'b1;
    forever begin
      @(negedge clk);
      in_valid      = 1'b0;
      density_valid = 1'b0;
      for (int eta = 0; eta < NumEta; eta++) begin
        in_row.tower[eta] = cct_tower_t'($urandom());
        in_row.raw[eta]   = cct_tower_t'($urandom());
      end
      in_row.index = 7'($urandom());
      in_tag       = cct_tag_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      for (int eta = 0; eta < NumEta; eta++) begin
        density[eta] = EtWidth'($urandom());
      end
      if (reset_left != 0) begin
        reset_left--;
      end
      while (next_stim < stim.size() && stim[next_stim].cycle == cycle) begin
        stim_t item;
        item = stim[next_stim];
        case (item.kind)
          StimDensity: begin
            density_valid = 1'b1;
            density       = item.density;
          end
          StimRow: begin
            in_valid     = 1'b1;
            in_row.index = 7'(item.index);
            in_row.phi   = phi_t'(item.phi);
            in_row.first = item.index == 0;
            in_row.last  = item.index == ReplayRows - 1;
            in_row.raw   = item.towers;
            if (item.index == 0) begin
              in_tag = item.tag;
            end
          end
          default: reset_left = item.length;
        endcase
        next_stim++;
      end
      if (next_stim < stim.size() && stim[next_stim].cycle < cycle) begin
        $fatal(1, "%s: stimulus out of order at cycle %0d", Name, cycle);
      end
    end
  end

  assign dut_rst_n = rst_n && reset_left == 0;

  // CHECK
  int unsigned checked;
  int unsigned latency;
  int unsigned total_jets;
  int unsigned full_lists;

  initial begin
    checked = 0;
    latency = 0;
    total_jets = 0;
    full_lists = 0;
    done = 1'b0;
    wait (loaded && rst_n);
    forever begin
      @(negedge clk);
      if (!dut_rst_n && jets_valid !== 1'b0) begin
        `UNIT_FAIL($sformatf("%s: jets valid during reset at cycle %0d", Name, cycle));
      end
      if (dut_rst_n && jets_valid) begin
        expect_t     item;
        int unsigned errors;
        int unsigned last_row;
        if (checked >= num_events)
          `UNIT_FAIL($sformatf("%s: unexpected jets at cycle %0d", Name, cycle));
        item     = expected[checked];
        errors   = 0;
        last_row = item.first_row + ReplayRows - 1;
        if (jets_tag != item.tag) begin
          $display("%s: event %0d tag %h expected %h", Name, checked, jets_tag, item.tag);
          errors++;
        end
        if (jet_count != JetCountWidth'(item.count)) begin
          $display("%s: event %0d jet count %0d expected %0d", Name, checked, jet_count,
                   item.count);
          errors++;
        end
        for (int slot = 0; slot < NumJets; slot++) begin
          if (jets[slot].full_et != JetSumWidth'(item.full_et[slot]) ||
              jets[slot].obj != item.obj[slot]) begin
            $display("%s: event %0d jet %0d got J %0d obj %h expected J %0d obj %h", Name, checked,
                     slot, jets[slot].full_et, jets[slot].obj, item.full_et[slot], item.obj[slot]);
            errors++;
          end
        end

        // Every event must come out after its last row, at one fixed distance from it.
        if (cycle <= last_row || cycle - last_row > JetLatencyLimit) begin
          $display("%s: event %0d jets at cycle %0d, last row at %0d", Name, checked, cycle,
                   last_row);
          errors++;
        end else if (latency == 0) begin
          latency = cycle - last_row;
        end else if (cycle - last_row != latency) begin
          $display("%s: event %0d latency %0d, earlier events %0d", Name, checked,
                   cycle - last_row, latency);
          errors++;
        end
        if (errors != 0) begin
          `UNIT_FAIL(
              $sformatf(
              "%s: event %0d (%s) failed with %0d mismatches", Name, checked, item.name, errors));
        end
        $display("%s: event %0d (%s) passed, %0d jets of %0d candidates", Name, checked, item.name,
                 item.count, item.candidates);
        total_jets += item.count;
        full_lists += int'(item.candidates > NumJets);
        checked++;
      end
      if (loaded && cycle >= end_cycle) begin
        if (checked != num_events) begin
          `UNIT_FAIL($sformatf("%s: %0d of %0d events checked", Name, checked, num_events));
        end
        if (full_lists == 0) begin
          `UNIT_FAIL($sformatf("%s: no event with more than %0d candidates", Name, NumJets));
        end
        if (!done) begin
          $display("%s: %0d events, %0d jets, jets valid %0d cycles after the last replay row",
                   Name, num_events, total_jets, latency);
        end
        done = 1'b1;
      end
    end
  end

endmodule
