// Far-tower records, label-indexed pools and the event energy sums.
module cct_props_far
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type in_row_t = logic,
    parameter type pool_t = logic,
    parameter type sums_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // far towers need only labels, ET and the first share
    input in_row_t in_row_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Clears the pools of the event's bank
    input logic event_valid_i,
    input logic event_parity_i,

    input phi_t [1:0][MaxSeeds-1:0] seed_phi_i,

    output pool_t [1:0][MaxSeeds-1:0] pools_o,
    output sums_t [1:0]               sums_o,
    output logic                      done_o,
    output logic                      done_parity_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned FirstIndex = (ReadoutRows - NumPhi) / 2;
  localparam int unsigned LastIndex = FirstIndex + NumPhi - 1;
  localparam int unsigned NumRecords = 3;  // far records kept per row
  localparam int unsigned CountWidth = $clog2(NumRecords + 2);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumEta + GroupSize - 1) / GroupSize;
  localparam int unsigned RowSumWidth = EtWidth + $clog2(NumEta);
  localparam int unsigned RowMomentWidth = RowSumWidth + EtaWidth;
  localparam int unsigned DphiWidth = PhiWidth;  // signed, -36 to 35
  localparam int unsigned RecordPhiWidth = RowSumWidth + DphiWidth;  // signed
  localparam int unsigned HalfPhi = NumPhi / 2;
  localparam pool_t PoolProbe = '0;
  localparam int unsigned PoolEtaWidth = $bits(PoolProbe.eta_moment);
  localparam int unsigned PoolPhiWidth = $bits(PoolProbe.phi_moment);

  typedef struct packed {
    logic                      valid;
    label_id_t                 label;
    logic [RowSumWidth-1:0]    et;
    logic [RowMomentWidth-1:0] eta_moment;
    logic [RecordPhiWidth-1:0] phi_moment;  // signed
    logic                      sat;
  } record_t;

  typedef struct packed {
    logic [RowSumWidth-1:0]    et;
    logic [RowMomentWidth-1:0] eta_moment;
    logic [RecordPhiWidth-1:0] phi_moment;  // signed
    logic                      sat;
  } addend_t;

  typedef struct packed {
    logic parity;
    logic first;
    logic last;
    phi_t phi;
  } meta_t;

  typedef struct packed {
    logic parity;
    logic last;
  } tail_t;

  // RUNS OF FAR TOWERS
  // Saturating count of run starts up to each tower, by doubling steps.
  function automatic logic [NumEta-1:0][CountWidth-1:0] count_starts(logic [NumEta-1:0] start);
    logic [NumEta-1:0][CountWidth-1:0] count;
    for (int eta = 0; eta < NumEta; eta++) begin
      count[eta] = CountWidth'(start[eta]);
    end
    for (int step = 1; step < NumEta; step *= 2) begin
      logic [NumEta-1:0][CountWidth-1:0] next;
      next = count;
      for (int eta = step; eta < NumEta; eta++) begin
        logic [CountWidth:0] sum;
        sum = (CountWidth + 1)'(count[eta]) + (CountWidth + 1)'(count[eta-step]);
        next[eta] = (sum > (CountWidth + 1)'(NumRecords + 1)) ? CountWidth'(NumRecords + 1) :
            CountWidth'(sum);
      end
      count = next;
    end
    return count;
  endfunction

  logic                                   valid1_q;
  meta_t                                  meta1_q;
  logic      [NumRecords-1:0][NumEta-1:0] member1_q;
  logic      [    NumEta-1:0]             dropped1_q;
  logic      [    NumEta-1:0]             unlabelled1_q;
  et_t       [    NumEta-1:0]             et1_q;
  logic      [    NumEta-1:0]             sat1_q;
  label_id_t [NumRecords-1:0]             label1_q;
  logic                                   row_ok;

  assign row_ok = in_valid_i && in_row_i.index >= 7'(FirstIndex) && in_row_i.index <= 7'(LastIndex);

  always_ff @(posedge clk_i) begin
    logic [NumEta-1:0] far;
    logic [NumEta-1:0] start;
    logic [NumEta-1:0][CountWidth-1:0] count;
    label_id_t [NumRecords-1:0] label;

    for (int eta = 0; eta < NumEta; eta++) begin
      far[eta] = in_row_i.tower[eta].label.valid && !in_row_i.tower[eta].share[0].valid;
    end
    start[0] = far[0];
    for (int eta = 1; eta < NumEta; eta++) begin
      start[eta] = far[eta] && !(far[eta-1] &&
          in_row_i.tower[eta-1].label.id == in_row_i.tower[eta].label.id);
    end
    count = count_starts(start);

    label = '0;
    for (int eta = 0; eta < NumEta; eta++) begin
      for (int index = 0; index < NumRecords; index++) begin
        logic in_record;
        in_record = count[eta] == CountWidth'(index + 1);
        label[index] |= (start[eta] && in_record) ? in_row_i.tower[eta].label.id : '0;
        member1_q[index][eta] <= far[eta] && in_record;
      end
      dropped1_q[eta]    <= far[eta] && count[eta] > CountWidth'(NumRecords);
      unlabelled1_q[eta] <= !in_row_i.tower[eta].label.valid;
      et1_q[eta]         <= in_row_i.tower[eta].tower.et;
      sat1_q[eta]        <= in_row_i.tower[eta].tower.sat;
    end
    label1_q <= label;

    meta1_q.parity <= in_row_i.parity;
    meta1_q.first  <= in_row_i.index == 7'(FirstIndex);
    meta1_q.last   <= in_row_i.index == 7'(LastIndex);
    meta1_q.phi    <= in_row_i.phi;
  end

  // GROUP SUMS
  logic                                                            valid2_q;
  meta_t                                                           meta2_q;
  logic      [NumRecords-1:0][  NumGroups-1:0][   RowSumWidth-1:0] record_et2_q;
  logic      [NumRecords-1:0][  NumGroups-1:0][RowMomentWidth-1:0] record_moment2_q;
  logic      [NumRecords-1:0]                                      record_valid2_q;
  logic      [NumRecords-1:0]                                      record_sat2_q;
  label_id_t [NumRecords-1:0]                                      label2_q;
  phi_t      [NumRecords-1:0]                                      seed_phi2_q;
  logic      [ NumGroups-1:0][RowSumWidth-1:0]                     dropped2_q;
  logic      [ NumGroups-1:0][RowSumWidth-1:0]                     unlabelled2_q;
  logic      [ NumGroups-1:0][RowSumWidth-1:0]                     total2_q;
  logic                                                            far_drop2_q;

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < NumGroups; group++) begin
      logic [NumRecords-1:0][RowSumWidth-1:0] record_et;
      logic [NumRecords-1:0][RowMomentWidth-1:0] record_moment;
      logic [RowSumWidth-1:0] dropped;
      logic [RowSumWidth-1:0] unlabelled;
      logic [RowSumWidth-1:0] total;
      record_et = '0;
      record_moment = '0;
      dropped = '0;
      unlabelled = '0;
      total = '0;
      for (int eta = group * GroupSize; eta < (group + 1) * GroupSize && eta < NumEta; eta++) begin
        for (int index = 0; index < NumRecords; index++) begin
          record_et[index] += member1_q[index][eta] ? RowSumWidth'(et1_q[eta]) : '0;
          record_moment[index] += member1_q[index][eta] ?
              RowMomentWidth'(et1_q[eta]) * RowMomentWidth'(eta) : '0;
        end
        dropped += dropped1_q[eta] ? RowSumWidth'(et1_q[eta]) : '0;
        unlabelled += unlabelled1_q[eta] ? RowSumWidth'(et1_q[eta]) : '0;
        total += RowSumWidth'(et1_q[eta]);
      end
      for (int index = 0; index < NumRecords; index++) begin
        record_et2_q[index][group]     <= record_et[index];
        record_moment2_q[index][group] <= record_moment[index];
      end
      dropped2_q[group]    <= dropped;
      unlabelled2_q[group] <= unlabelled;
      total2_q[group]      <= total;
    end

    for (int index = 0; index < NumRecords; index++) begin
      record_valid2_q[index] <= |member1_q[index];
      record_sat2_q[index]   <= |(member1_q[index] & sat1_q);
      seed_phi2_q[index]     <= seed_phi_i[meta1_q.parity][label1_q[index]];
    end
    label2_q    <= label1_q;
    far_drop2_q <= |dropped1_q;
    meta2_q     <= meta1_q;
  end

  // ROW SUMS
  logic                                     valid3_q;
  tail_t                                    meta3_q;
  logic                                     first3_q;
  record_t [ NumRecords-1:0]                record3_q;
  logic    [ NumRecords-1:0][DphiWidth-1:0] dphi3_q;
  logic    [RowSumWidth-1:0]                dropped3_q;
  logic    [RowSumWidth-1:0]                unlabelled3_q;
  logic    [RowSumWidth-1:0]                total3_q;
  logic                                     far_drop3_q;

  // Phi difference modulo 72 into -36 to 35
  function automatic logic [DphiWidth-1:0] wrap_dphi(phi_t to, phi_t from);
    int difference;
    difference = int'(to) - int'(from);
    if (difference >= int'(HalfPhi)) begin
      difference -= NumPhi;
    end else if (difference < -int'(HalfPhi)) begin
      difference += NumPhi;
    end
    return DphiWidth'(difference);
  endfunction

  always_ff @(posedge clk_i) begin
    logic [RowSumWidth-1:0] dropped;
    logic [RowSumWidth-1:0] unlabelled;
    logic [RowSumWidth-1:0] total;
    dropped = '0;
    unlabelled = '0;
    total = '0;
    for (int index = 0; index < NumRecords; index++) begin
      logic [RowSumWidth-1:0] et;
      logic [RowMomentWidth-1:0] moment;
      et = '0;
      moment = '0;
      for (int group = 0; group < NumGroups; group++) begin
        et += record_et2_q[index][group];
        moment += record_moment2_q[index][group];
      end
      record3_q[index].valid      <= record_valid2_q[index];
      record3_q[index].label      <= label2_q[index];
      record3_q[index].et         <= et;
      record3_q[index].eta_moment <= moment;
      record3_q[index].phi_moment <= '0;
      record3_q[index].sat        <= record_sat2_q[index];
      dphi3_q[index]              <= wrap_dphi(meta2_q.phi, seed_phi2_q[index]);
    end
    for (int group = 0; group < NumGroups; group++) begin
      dropped += dropped2_q[group];
      unlabelled += unlabelled2_q[group];
      total += total2_q[group];
    end
    dropped3_q     <= dropped;
    unlabelled3_q  <= unlabelled;
    total3_q       <= total;
    far_drop3_q    <= far_drop2_q;
    meta3_q.parity <= meta2_q.parity;
    meta3_q.last   <= meta2_q.last;
    first3_q       <= meta2_q.first;
  end

  // PHI MOMENTS
  logic                     valid4_q;
  tail_t                    meta4_q;
  record_t [NumRecords-1:0] record4_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < NumRecords; index++) begin
      record4_q[index] <= record3_q[index];
      record4_q[index].phi_moment <= RecordPhiWidth'($signed(
          {1'b0, record3_q[index].et}
      ) * $signed(
          dphi3_q[index]
      ));
    end
    meta4_q.parity <= meta3_q.parity;
    meta4_q.last   <= meta3_q.last;
  end

  // MERGE OF RECORDS WITH ONE LABEL
  // The first record of a label takes the later ones, so the pool sees each label once per row.
  logic                     valid5_q;
  tail_t                    meta5_q;
  record_t [NumRecords-1:0] record5_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < NumRecords; index++) begin
      record_t merged;
      merged = record4_q[index];
      for (int later = index + 1; later < NumRecords; later++) begin
        if (record4_q[later].valid && record4_q[later].label == record4_q[index].label) begin
          merged.et = merged.et + record4_q[later].et;
          merged.eta_moment = merged.eta_moment + record4_q[later].eta_moment;
          merged.phi_moment = merged.phi_moment + record4_q[later].phi_moment;
          merged.sat = merged.sat || record4_q[later].sat;
        end
      end
      for (int earlier = 0; earlier < index; earlier++) begin
        if (record4_q[earlier].valid && record4_q[earlier].label == record4_q[index].label) begin
          merged.valid = 1'b0;
        end
      end
      record5_q[index] <= merged;
    end
    meta5_q <= meta4_q;
  end

  // POOLS
  // Each entry has its own adder, shared by the two banks.
  pool_t [1:0][MaxSeeds-1:0] pools_q;

  for (genvar label = 0; label < MaxSeeds; label++) begin : g_pool
    logic    [NumRecords-1:0] hit;
    addend_t                  add;
    pool_t                    current;
    pool_t                    sum;

    always_comb begin
      add = '0;
      for (int index = 0; index < NumRecords; index++) begin
        hit[index] = record5_q[index].valid && record5_q[index].label == label_id_t'(label);
        add.et |= hit[index] ? record5_q[index].et : '0;
        add.eta_moment |= hit[index] ? record5_q[index].eta_moment : '0;
        add.phi_moment |= hit[index] ? record5_q[index].phi_moment : '0;
        add.sat |= hit[index] && record5_q[index].sat;
      end

      current = meta5_q.parity ? pools_q[1][label] : pools_q[0][label];
      sum.et = current.et + FullSumWidth'(add.et);
      sum.eta_moment = current.eta_moment + PoolEtaWidth'(add.eta_moment);
      sum.phi_moment = current.phi_moment + PoolPhiWidth'($signed(add.phi_moment));
      sum.sat = current.sat || add.sat;
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always_ff @(posedge clk_i) begin
        if (event_valid_i && event_parity_i == bank[0]) begin
          pools_q[bank][label] <= '0;
        end else if (valid5_q && |hit && meta5_q.parity == bank[0]) begin
          pools_q[bank][label] <= sum;
        end
      end
    end
  end

  assign pools_o = pools_q;

  // EVENT SUMS
  logic  [FullSumWidth-1:0] total_q;
  logic  [FullSumWidth-1:0] unclustered_q;
  logic                     far_drop_q;
  sums_t [             1:0] sums_q;

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      logic [FullSumWidth-1:0] total;
      logic [FullSumWidth-1:0] unclustered;
      logic far_drop;
      total = FullSumWidth'(total3_q) + (first3_q ? '0 : total_q);
      unclustered = FullSumWidth'(unlabelled3_q) + FullSumWidth'(dropped3_q) +
          (first3_q ? '0 : unclustered_q);
      far_drop = far_drop3_q || (!first3_q && far_drop_q);
      total_q       <= total;
      unclustered_q <= unclustered;
      far_drop_q    <= far_drop;
      if (meta3_q.last) begin
        sums_q[meta3_q.parity].total       <= total;
        sums_q[meta3_q.parity].unclustered <= unclustered;
        sums_q[meta3_q.parity].far_drop    <= far_drop;
      end
    end
  end

  assign sums_o = sums_q;

  // VALID CHAIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q      <= 1'b0;
      valid2_q      <= 1'b0;
      valid3_q      <= 1'b0;
      valid4_q      <= 1'b0;
      valid5_q      <= 1'b0;
      done_o        <= 1'b0;
      done_parity_o <= 1'b0;
    end else begin
      valid1_q      <= row_ok;
      valid2_q      <= valid1_q;
      valid3_q      <= valid2_q;
      valid4_q      <= valid3_q;
      valid5_q      <= valid4_q;
      done_o        <= valid5_q && meta5_q.last;
      done_parity_o <= meta5_q.parity;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(event_valid_i && valid5_q && event_parity_i == meta5_q.parity))
  else $error("pool bank cleared while it accumulates");
  for (genvar index = 1; index < NumRecords; index++) begin : g_merged
    for (genvar earlier = 0; earlier < index; earlier++) begin : g_earlier
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       valid5_q && record5_q[earlier].valid && record5_q[index].valid |->
                       record5_q[earlier].label != record5_q[index].label)
      else $error("far records not merged");
    end
  end
`endif

endmodule
