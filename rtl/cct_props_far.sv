// Far-tower records by label, label-indexed pools and the event energy sums.
module cct_props_far
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned RowLabels = 8,  // far labels accumulated per row
    parameter int unsigned PoolsLatency = 5,  // last share row in to done, checked in every run
    parameter int unsigned NumLabels = MaxSeeds,  // fewer only for a layout at reduced size
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      logic parity;
      struct packed {
        cct_label_t     label;
        cct_own_label_t own;
        cct_tower_t     tower;
        struct packed {
          logic                           valid;
          logic [4:0]                     position;
          et_t                            part;
          logic [CentroidWeightWidth-1:0] weight;
        } [1:0] share;
      } [Cfg.num_eta-1:0] tower;
    },
    parameter type pool_t = struct packed {
      logic [FullSumWidth-1:0]          et;
      logic [FullSumWidth+EtaWidth-1:0] eta_moment;
      logic [FullSumWidth+PhiWidth-1:0] phi_moment;
      logic                             sat;
    },
    parameter type sums_t = struct packed {
      logic [FullSumWidth-1:0] total;
      logic [FullSumWidth-1:0] unclustered;
      logic                    far_drop;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // far towers need only labels, ET and the first share
    input in_row_t in_row_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Clears the event's pool bank
    input logic event_valid_i,
    input logic event_parity_i,

    input phi_t [1:0][NumLabels-1:0] seed_phi_i,

    output pool_t [1:0][NumLabels-1:0] pools_o,
    output sums_t [1:0]                sums_o,
    output logic                       done_o,
    output logic                       done_parity_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned FirstIndex = (ReadoutRows - NumPhi) / 2;
  localparam int unsigned LastIndex = FirstIndex + NumPhi - 1;
  localparam int unsigned CountWidth = $clog2(RowLabels + 2);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumEta + GroupSize - 1) / GroupSize;
  localparam int unsigned RowSumWidth = EtWidth + $clog2(NumEta);
  localparam int unsigned RowMomentWidth = RowSumWidth + EtaWidth;
  localparam int unsigned TowerMomentWidth = EtWidth + EtaWidth;
  localparam int unsigned DphiWidth = PhiWidth;  // signed, -36 to 35
  localparam int unsigned RecordPhiWidth = RowSumWidth + DphiWidth;  // signed
  localparam int unsigned HalfPhi = NumPhi / 2;
  localparam int unsigned IndexWidth = $clog2(NumLabels);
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

  // LABEL SLOTS
  // The far labels of a row take slots in the order of their first far tower from eta 0 up. A
  // tower is the first of its label when no far tower below it carries the same label.
  function automatic logic [NumEta-1:0] first_of_label(logic [NumEta-1:0] far,
                                                       label_id_t [NumEta-1:0] id);
    logic [NumEta-1:0] first;
    for (int eta = 0; eta < NumEta; eta++) begin
      logic seen;
      seen = 1'b0;
      for (int below = 0; below < eta; below++) begin
        seen |= far[below] && id[below] == id[eta];
      end
      first[eta] = far[eta] && !seen;
    end
    return first;
  endfunction

  // Saturating prefix count
  function automatic logic [NumEta-1:0][CountWidth-1:0] count_firsts(logic [NumEta-1:0] first);
    logic [NumEta-1:0][CountWidth-1:0] count;
    for (int eta = 0; eta < NumEta; eta++) begin
      count[eta] = CountWidth'(first[eta]);
    end
    for (int step = 1; step < NumEta; step *= 2) begin
      logic [NumEta-1:0][CountWidth-1:0] next;
      next = count;
      for (int eta = step; eta < NumEta; eta++) begin
        logic [CountWidth:0] sum;
        sum = (CountWidth + 1)'(count[eta]) + (CountWidth + 1)'(count[eta-step]);
        next[eta] = (sum > (CountWidth + 1)'(RowLabels + 1)) ? CountWidth'(RowLabels + 1) :
            CountWidth'(sum);
      end
      count = next;
    end
    return count;
  endfunction

  logic                      valid1_q;
  meta_t                     meta1_q;
  logic      [   NumEta-1:0] far1_q;
  label_id_t [   NumEta-1:0] id1_q;
  logic      [   NumEta-1:0] unlabelled1_q;
  et_t       [   NumEta-1:0] et1_q;
  logic      [   NumEta-1:0] sat1_q;
  logic      [RowLabels-1:0] slot_valid1_q;
  label_id_t [RowLabels-1:0] slot_label1_q;
  logic                      row_ok;

  assign row_ok = in_valid_i && in_row_i.index >= RowIndexWidth'(FirstIndex) && in_row_i.index <= RowIndexWidth'(LastIndex);

  always_ff @(posedge clk_i) begin
    logic [NumEta-1:0] far;
    label_id_t [NumEta-1:0] id;
    logic [NumEta-1:0] first;
    logic [NumEta-1:0][CountWidth-1:0] count;
    logic [RowLabels-1:0] slot_valid;
    label_id_t [RowLabels-1:0] slot_label;

    for (int eta = 0; eta < NumEta; eta++) begin
      far[eta] = in_row_i.tower[eta].label.valid && !in_row_i.tower[eta].share[0].valid;
      id[eta]  = in_row_i.tower[eta].label.id;
    end
    first = first_of_label(far, id);
    count = count_firsts(first);

    slot_valid = '0;
    slot_label = '0;
    for (int eta = 0; eta < NumEta; eta++) begin
      for (int slot = 0; slot < RowLabels; slot++) begin
        logic take;
        take = first[eta] && count[eta] == CountWidth'(slot + 1);
        slot_valid[slot] |= take;
        slot_label[slot] |= take ? id[eta] : '0;
      end
    end

    for (int eta = 0; eta < NumEta; eta++) begin
      far1_q[eta]        <= far[eta];
      id1_q[eta]         <= id[eta];
      unlabelled1_q[eta] <= !in_row_i.tower[eta].label.valid;
      et1_q[eta]         <= in_row_i.tower[eta].tower.et;
      sat1_q[eta]        <= in_row_i.tower[eta].tower.sat;
    end
    slot_valid1_q <= slot_valid;
    slot_label1_q <= slot_label;

    meta1_q.parity <= in_row_i.parity;
    meta1_q.first  <= in_row_i.index == RowIndexWidth'(FirstIndex);
    meta1_q.last   <= in_row_i.index == RowIndexWidth'(LastIndex);
    meta1_q.phi    <= in_row_i.phi;
  end

  // GROUP SUMS
  // A far tower belongs to the slot of its label. A far tower whose label has no slot is dropped.
  logic      [RowLabels-1:0][     NumEta-1:0]                     member;
  logic      [   NumEta-1:0]                                      dropped;
  logic                                                           valid2_q;
  meta_t                                                          meta2_q;
  logic      [RowLabels-1:0][  NumGroups-1:0][   RowSumWidth-1:0] record_et2_q;
  logic      [RowLabels-1:0][  NumGroups-1:0][RowMomentWidth-1:0] record_moment2_q;
  logic      [RowLabels-1:0]                                      record_valid2_q;
  logic      [RowLabels-1:0]                                      record_sat2_q;
  label_id_t [RowLabels-1:0]                                      label2_q;
  phi_t      [RowLabels-1:0]                                      seed_phi2_q;
  logic      [NumGroups-1:0][RowSumWidth-1:0]                     dropped2_q;
  logic      [NumGroups-1:0][RowSumWidth-1:0]                     unlabelled2_q;
  logic      [NumGroups-1:0][RowSumWidth-1:0]                     total2_q;
  logic                                                           far_drop2_q;

  always_comb begin
    for (int eta = 0; eta < NumEta; eta++) begin
      logic kept;
      kept = 1'b0;
      for (int slot = 0; slot < RowLabels; slot++) begin
        member[slot][eta] = far1_q[eta] && slot_valid1_q[slot] && id1_q[eta] == slot_label1_q[slot];
        kept |= member[slot][eta];
      end
      dropped[eta] = far1_q[eta] && !kept;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < NumGroups; group++) begin
      logic [RowLabels-1:0][RowSumWidth-1:0] record_et;
      logic [RowLabels-1:0][RowMomentWidth-1:0] record_moment;
      logic [RowSumWidth-1:0] dropped_sum;
      logic [RowSumWidth-1:0] unlabelled;
      logic [RowSumWidth-1:0] total;
      record_et = '0;
      record_moment = '0;
      dropped_sum = '0;
      unlabelled = '0;
      total = '0;
      for (int eta = group * GroupSize; eta < (group + 1) * GroupSize && eta < NumEta; eta++) begin
        logic [TowerMomentWidth-1:0] moment;
        moment = TowerMomentWidth'(et1_q[eta]) * TowerMomentWidth'(eta);
        for (int slot = 0; slot < RowLabels; slot++) begin
          record_et[slot] += member[slot][eta] ? RowSumWidth'(et1_q[eta]) : '0;
          record_moment[slot] += member[slot][eta] ? RowMomentWidth'(moment) : '0;
        end
        dropped_sum += dropped[eta] ? RowSumWidth'(et1_q[eta]) : '0;
        unlabelled += unlabelled1_q[eta] ? RowSumWidth'(et1_q[eta]) : '0;
        total += RowSumWidth'(et1_q[eta]);
      end
      for (int slot = 0; slot < RowLabels; slot++) begin
        record_et2_q[slot][group]     <= record_et[slot];
        record_moment2_q[slot][group] <= record_moment[slot];
      end
      dropped2_q[group]    <= dropped_sum;
      unlabelled2_q[group] <= unlabelled;
      total2_q[group]      <= total;
    end

    for (int slot = 0; slot < RowLabels; slot++) begin
      record_sat2_q[slot] <= |(member[slot] & sat1_q);
      seed_phi2_q[slot]   <= seed_phi_i[meta1_q.parity][IndexWidth'(slot_label1_q[slot])];
    end
    record_valid2_q <= slot_valid1_q;
    label2_q        <= slot_label1_q;
    far_drop2_q     <= |dropped;
    meta2_q         <= meta1_q;
  end

  // ROW SUMS
  logic                                     valid3_q;
  tail_t                                    meta3_q;
  logic                                     first3_q;
  record_t [  RowLabels-1:0]                record3_q;
  logic    [  RowLabels-1:0][DphiWidth-1:0] dphi3_q;
  logic    [RowSumWidth-1:0]                dropped3_q;
  logic    [RowSumWidth-1:0]                unlabelled3_q;
  logic    [RowSumWidth-1:0]                total3_q;
  logic                                     far_drop3_q;

  // Wrapped phi difference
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
    logic [RowSumWidth-1:0] dropped_sum;
    logic [RowSumWidth-1:0] unlabelled;
    logic [RowSumWidth-1:0] total;
    dropped_sum = '0;
    unlabelled = '0;
    total = '0;
    for (int slot = 0; slot < RowLabels; slot++) begin
      logic [RowSumWidth-1:0] et;
      logic [RowMomentWidth-1:0] moment;
      et = '0;
      moment = '0;
      for (int group = 0; group < NumGroups; group++) begin
        et += record_et2_q[slot][group];
        moment += record_moment2_q[slot][group];
      end
      record3_q[slot].valid      <= record_valid2_q[slot];
      record3_q[slot].label      <= label2_q[slot];
      record3_q[slot].et         <= et;
      record3_q[slot].eta_moment <= moment;
      record3_q[slot].phi_moment <= '0;
      record3_q[slot].sat        <= record_sat2_q[slot];
      dphi3_q[slot]              <= wrap_dphi(meta2_q.phi, seed_phi2_q[slot]);
    end
    for (int group = 0; group < NumGroups; group++) begin
      dropped_sum += dropped2_q[group];
      unlabelled += unlabelled2_q[group];
      total += total2_q[group];
    end
    dropped3_q     <= dropped_sum;
    unlabelled3_q  <= unlabelled;
    total3_q       <= total;
    far_drop3_q    <= far_drop2_q;
    meta3_q.parity <= meta2_q.parity;
    meta3_q.last   <= meta2_q.last;
    first3_q       <= meta2_q.first;
  end

  // PHI MOMENTS
  logic                    valid4_q;
  tail_t                   meta4_q;
  record_t [RowLabels-1:0] record4_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RowLabels; slot++) begin
      record4_q[slot] <= record3_q[slot];
      record4_q[slot].phi_moment <= RecordPhiWidth'($signed(
          {1'b0, record3_q[slot].et}
      ) * $signed(
          dphi3_q[slot]
      ));
    end
    meta4_q.parity <= meta3_q.parity;
    meta4_q.last   <= meta3_q.last;
  end

  // POOLS
  // The slots of a row hold distinct labels, so each entry takes at most one record per row.
  // Each entry has its own adder, shared by the two banks, because the rows of two events never
  // reach this stage together.
  pool_t [1:0][NumLabels-1:0] pools_q;

  for (genvar label = 0; label < NumLabels; label++) begin : g_pool
    logic    [RowLabels-1:0] hit;
    addend_t                 add;
    pool_t                   current;
    pool_t                   sum;

    always_comb begin
      add = '0;
      for (int slot = 0; slot < RowLabels; slot++) begin
        hit[slot] = record4_q[slot].valid && record4_q[slot].label == label_id_t'(label);
        add.et |= hit[slot] ? record4_q[slot].et : '0;
        add.eta_moment |= hit[slot] ? record4_q[slot].eta_moment : '0;
        add.phi_moment |= hit[slot] ? record4_q[slot].phi_moment : '0;
        add.sat |= hit[slot] && record4_q[slot].sat;
      end

      current = meta4_q.parity ? pools_q[1][label] : pools_q[0][label];
      sum.et = current.et + FullSumWidth'(add.et);
      sum.eta_moment = current.eta_moment + PoolEtaWidth'(add.eta_moment);
      sum.phi_moment = current.phi_moment + PoolPhiWidth'($signed(add.phi_moment));
      sum.sat = current.sat || add.sat;
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always_ff @(posedge clk_i) begin
        if (event_valid_i && event_parity_i == bank[0]) begin
          pools_q[bank][label] <= '0;
        end else if (valid4_q && |hit && meta4_q.parity == bank[0]) begin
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
      done_o        <= 1'b0;
      done_parity_o <= 1'b0;
    end else begin
      valid1_q      <= row_ok;
      valid2_q      <= valid1_q;
      valid3_q      <= valid2_q;
      valid4_q      <= valid3_q;
      done_o        <= valid4_q && meta4_q.last;
      done_parity_o <= meta4_q.parity;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (RowLabels >= 1 && RowLabels <= NumEta)
    else $fatal(1, "far labels per row out of range");

  // The event pulse loads the seed phi bank and clears the pool bank of its parity, so no row of
  // that parity may be in the stage then: every lookup reads its own event's seed phi, and every
  // pool write lands in its own event's bank.
  logic [4:0] flight_valid;  // input, then stages 1 to 4
  logic [4:0] flight_parity;

  assign flight_valid = {row_ok, valid1_q, valid2_q, valid3_q, valid4_q};
  assign flight_parity = {
    in_row_i.parity, meta1_q.parity, meta2_q.parity, meta3_q.parity, meta4_q.parity
  };

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> (flight_valid & ~(flight_parity ^ {5{event_parity_i}})) == '0)
  else
    $error(
        "seed phi or pool bank %0d replaced while a row of its event is in the far stage",
        event_parity_i
    );

  // One slot per far tower
  for (genvar eta = 0; eta < NumEta; eta++) begin : g_one_slot
    logic [RowLabels-1:0] slot_hits;

    always_comb begin
      for (int slot = 0; slot < RowLabels; slot++) begin
        slot_hits[slot] = member[slot][eta];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) valid1_q |-> $onehot0(slot_hits))
    else $error("far tower at eta %0d matches more than one slot", eta);
  end

  logic [RowSumWidth-1:0] far_et2_q;
  logic [RowSumWidth-1:0] far_et3_q;
  logic [RowSumWidth+3:0] slot_sum3;

  always_ff @(posedge clk_i) begin
    logic [RowSumWidth-1:0] sum;
    sum = '0;
    for (int eta = 0; eta < NumEta; eta++) begin
      sum += far1_q[eta] ? RowSumWidth'(et1_q[eta]) : '0;
    end
    far_et2_q <= sum;
    far_et3_q <= far_et2_q;
  end

  always_comb begin
    slot_sum3 = (RowSumWidth + 4)'(dropped3_q);
    for (int slot = 0; slot < RowLabels; slot++) begin
      slot_sum3 += record3_q[slot].valid ? (RowSumWidth + 4)'(record3_q[slot].et) : '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid3_q |-> slot_sum3 == (RowSumWidth + 4)'(far_et3_q))
  else $error("slot and dropped ET %0d differ from the row's far ET %0d", slot_sum3, far_et3_q);

  // The pools are complete a fixed number of cycles after the last share row, whatever the
  // event's far towers. The properties hold this latency against the cluster deadline.
  logic [PoolsLatency-1:0] last_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_q <= '0;
    end else begin
      last_in_q <= PoolsLatency'({
        last_in_q, row_ok && in_row_i.index == RowIndexWidth'(LastIndex)
      });
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o == last_in_q[PoolsLatency-1])
  else $error("far pools done off their latency of %0d cycles", PoolsLatency);

  // Slots packed and distinct
  for (genvar slot = 1; slot < RowLabels; slot++) begin : g_distinct
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid2_q && record_valid2_q[slot] |-> record_valid2_q[slot-1])
    else $error("far label slot %0d filled before slot %0d", slot, slot - 1);
    for (genvar earlier = 0; earlier < slot; earlier++) begin : g_earlier
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       valid4_q && record4_q[earlier].valid && record4_q[slot].valid |->
                       record4_q[earlier].label != record4_q[slot].label)
      else $error("far label slots %0d and %0d hold one label", earlier, slot);
    end
  end
`endif

endmodule
