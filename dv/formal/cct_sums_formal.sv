// Proof harness of the energy sums: event order, the missing-ET join and the fixed offset.
module cct_sums_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                         clk_i,
    input logic                         start_i,
    input cct_tower_t     [ NumEta-1:0] tower_i,
    input cct_tower_t     [ NumEta-1:0] raw_i,
    input cct_tag_t                     tag_i,
    input cct_jet_entry_t [NumJets-1:0] jets_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);

  // The jets of an event arrive 15 cycles after its last replay row, at age 102, and its sums
  // leave three cycles later. At eta 4 the missing ET leaves the CORDIC at age 100.
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned JetsAge = ReplayRows - 1 + 15;
  localparam int unsigned SumsAge = JetsAge + 3;
  localparam int unsigned PolarAge = JetsAge - 2;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(SumsAge + 1);
  localparam int unsigned NumSlots = 1 << SlotIndexWidth;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } in_row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // REPLAY ROWS AND REFERENCE
  // Rows 64 to 71, 0 to 71 and 0 to 7 by replay index.
  logic                                 in_valid;
  logic                                 in_first;
  logic                                 in_last;
  logic     [        6:0]               in_index;
  phi_t                                 in_phi;
  in_row_t                              in_row;
  logic                                 expect_valid;
  logic                                 expect_first;
  logic                                 expect_last;
  cct_tag_t                             expect_tag;
  logic     [Entries-1:0]               live;
  logic     [Entries-1:0][AgeWidth-1:0] age;
  cct_tag_t [Entries-1:0]               tags;

  cct_row_order #(
      .Rows    (ReplayRows),
      .HaloRows(HaloRows),
      .Offset  (JetsAge),
      .OutRows (SumsAge - JetsAge + 1),
      .Entries (Entries),
      .Slot    (SlotCycles),
      .tag_t   (cct_tag_t)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .tag_i         (tag_i),
      .valid_o       (in_valid),
      .first_o       (in_first),
      .last_o        (in_last),
      .index_o       (in_index),
      .phi_o         (in_phi),
      .expect_valid_o(expect_valid),
      .expect_first_o(expect_first),
      .expect_last_o (expect_last),
      .expect_tag_o  (expect_tag),
      .live_o        (live),
      .age_o         (age),
      .tags_o        (tags)
  );

  always_comb begin
    in_row       = '0;
    in_row.first = in_first;
    in_row.last  = in_last;
    in_row.phi   = in_phi;
    in_row.index = in_index;
    in_row.tower = tower_i;
    in_row.raw   = raw_i;
  end

  // UNIT
  logic      jets_valid;
  cct_tag_t  jets_tag;
  logic      sums_valid;
  cct_sums_t sums;
  cct_tag_t  sums_tag;

  cct_sums #(
      .Cfg     (Cfg),
      .in_row_t(in_row_t)
  ) u_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid),
      .in_row_i    (in_row),
      .in_tag_i    (tag_i),
      .jets_valid_i(jets_valid),
      .jets_i      (jets_i),
      .jets_tag_i  (jets_tag),
      .sums_valid_o(sums_valid),
      .sums_o      (sums),
      .sums_tag_o  (sums_tag)
  );

  // The jets come with the event's tag at the first expected cycle, the sums at the last.
  assign jets_valid = expect_first;
  assign jets_tag   = expect_tag;

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // One result per event, in order, with the event's tag, at a fixed offset
      assert (sums_valid == expect_last);
      if (sums_valid) begin
        assert (sums_tag == expect_tag);
      end

      // HT joins the missing ET of its own event, never waiting at this schedule
      if (u_sums.ht_ready) begin
        assert (u_sums.met_store_q[u_sums.ht_slot].seq == u_sums.group_tag_q.seq);
      end
      assert (!u_sums.wait_valid_q);
    end
  end

  // Unit state against the reference, for the induction
  always_comb begin
    if (rst_ni) begin
      for (int slot = 0; slot < int'(NumSlots); slot++) begin
        logic held;
        held = 1'b0;
        for (int i = 0; i < int'(Entries); i++) begin
          held |= live[i] && 32'(age[i]) > PolarAge && 32'(age[i]) <= JetsAge + 2 &&
              tags[i].seq[SlotIndexWidth-1:0] == SlotIndexWidth'(slot);
        end
        assert (u_sums.met_held_q[slot] == held);
      end
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i] && 32'(age[i]) < SlotCycles) begin
          assert (u_sums.event_seq_q == tags[i].seq);
        end
        if (live[i] && 32'(age[i]) > PolarAge && 32'(age[i]) <= JetsAge + 2) begin
          assert (u_sums.met_store_q[tags[i].seq[SlotIndexWidth-1:0]].seq == tags[i].seq);
        end
      end
    end
  end

endmodule
