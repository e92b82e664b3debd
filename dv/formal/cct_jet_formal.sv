// Proof harness of the jet finder: event order and the fixed offset of the jet lists.
module cct_jet_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                                 clk_i,
    input logic                                 start_i,
    input cct_tower_t [NumEta-1:0]              tower_i,
    input cct_tower_t [NumEta-1:0]              raw_i,
    input cct_tag_t                             tag_i,
    input logic                                 density_valid_i,
    input logic       [NumEta-1:0][EtWidth-1:0] density_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);

  // The list of an event is valid 15 cycles after its last replay row, which arrives at age 87.
  // Its first centre row loads the event context at age 24.
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned Offset = ReplayRows - 1 + 15;
  localparam int unsigned StartAge = 2 * HaloRows + 8;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + 2);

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
      .Offset  (Offset),
      .OutRows (1),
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
  logic                               jets_valid;
  cct_jet_entry_t [      NumJets-1:0] jets;
  logic           [JetCountWidth-1:0] jet_count;
  cct_tag_t                           jets_tag;

  cct_jet #(
      .Cfg     (Cfg),
      .in_row_t(in_row_t)
  ) u_jet (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid),
      .in_row_i       (in_row),
      .in_tag_i       (tag_i),
      .density_valid_i(density_valid_i),
      .density_i      (density_i),
      .jets_valid_o   (jets_valid),
      .jets_o         (jets),
      .jet_count_o    (jet_count),
      .jets_tag_o     (jets_tag)
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // One list per event, in order, with the event's tag, at a fixed offset
      assert (jets_valid == expect_valid);
      if (jets_valid) begin
        assert (jets_tag == expect_tag);
      end
    end
  end

  // Unit state against the reference, for the induction
  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i] && 32'(age[i]) < SlotCycles) begin
          assert (u_jet.tag_in_q == tags[i]);
        end
        if (live[i] && 32'(age[i]) > StartAge) begin
          assert (u_jet.tag_q == tags[i]);
        end
      end
    end
  end

endmodule
