// Proof harness of the seed finder: event order and the fixed offset of the label rows.
module cct_seed_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                    clk_i,
    input logic                    start_i,
    input cct_tower_t [NumEta-1:0] tower_i,
    input cct_tower_t [NumEta-1:0] raw_i,
    input cct_tag_t                tag_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);

  // Replay index 9 centres row 0 at age 9, compare stage at 10, label row 0 out at 11
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned Offset = HaloRows + 3;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + NumPhi + 1);

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } in_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } out_row_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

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
      .OutRows (NumPhi),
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
  logic       out_valid;
  out_row_t   out_row;
  cct_tag_t   out_tag;
  logic       delay_valid;
  delay_row_t delay_row;

  cct_seed #(
      .Cfg(Cfg)
  ) u_seed (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid),
      .in_row_i     (in_row),
      .in_tag_i     (tag_i),
      .out_valid_o  (out_valid),
      .out_row_o    (out_row),
      .out_tag_o    (out_tag),
      .delay_valid_o(delay_valid),
      .delay_row_o  (delay_row),
      .flag_valid_o (),
      .flag_o       ()
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Every event labelled once, in order, with its own tag, at a fixed offset
      assert (out_valid == expect_valid);
      assert (delay_valid == expect_valid);
      if (out_valid) begin
        assert (out_row.first == expect_first && delay_row.first == expect_first);
        assert (out_row.last == expect_last && delay_row.last == expect_last);
        assert (out_tag == expect_tag);
      end
    end
  end

  // Unit state against the reference, for the induction
  function automatic logic live_at(int unsigned low, int unsigned high);
    logic found;
    found = 1'b0;
    for (int i = 0; i < int'(Entries); i++) begin
      found |= live[i] && 32'(age[i]) >= low && 32'(age[i]) <= high;
    end
    return found;
  endfunction

  always_comb begin
    if (rst_ni) begin
      assert (u_seed.s1_valid == live_at(Offset - 1, Offset + NumPhi - 2));
      assert (u_seed.s1_first == live_at(Offset - 1, Offset - 1));
      assert (u_seed.s1_last == live_at(Offset + NumPhi - 2, Offset + NumPhi - 2));
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i]) begin
          assert (u_seed.tag_q == tags[i]);
        end
      end
    end
  end

endmodule
