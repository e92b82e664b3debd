// Proof harness of the pile-up stage: event order and the fixed offset of the replay.
module cct_pileup_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                      clk_i,
    input logic                      start_i,
    input cct_tower_t [  NumEta-1:0] tower_i,
    input cct_tag_t                  tag_i,
    input logic                      lane_fail_valid_i,
    input logic       [NumEta/4-1:0] lane_fail_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);

  // Calibrated row 71 at age 72, sums read at 73, density at 74, replay index 0 read at 75
  localparam int unsigned DensityAge = NumPhi + 2;
  localparam int unsigned Offset = DensityAge + 3;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + ReplayRows + 1);

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_tower_t [NumEta-1:0] tower;
  } in_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } out_row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // CALIBRATED ROWS AND REFERENCE
  logic                                 in_valid;
  logic                                 in_first;
  logic                                 in_last;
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
      .Rows   (NumPhi),
      .Offset (Offset),
      .OutRows(ReplayRows),
      .Entries(Entries),
      .Slot   (SlotCycles),
      .tag_t  (cct_tag_t)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .tag_i         (tag_i),
      .valid_o       (in_valid),
      .first_o       (in_first),
      .last_o        (in_last),
      .index_o       (),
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
    in_row.tower = tower_i;
  end

  // UNIT
  logic     out_valid;
  out_row_t out_row;
  cct_tag_t out_tag;

  cct_pileup #(
      .Cfg(Cfg)
  ) u_pileup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid),
      .in_row_i         (in_row),
      .in_tag_i         (tag_i),
      .lane_fail_valid_i(lane_fail_valid_i),
      .lane_fail_i      (lane_fail_i),
      .out_valid_o      (out_valid),
      .out_row_o        (out_row),
      .out_tag_o        (out_tag),
      .density_valid_o  (),
      .density_o        (),
      .flag_valid_o     (),
      .flag_o           ()
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Every event replayed once, in order, with its own tag, at a fixed offset
      assert (out_valid == expect_valid);
      if (out_valid) begin
        assert (out_row.first == expect_first);
        assert (out_row.last == expect_last);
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
      assert (u_pileup.row_valid_q == live_at(1, NumPhi));
      assert (u_pileup.sums_done_q == live_at(NumPhi + 1, NumPhi + 1));
      assert (u_pileup.recip_valid_q == live_at(DensityAge, DensityAge));
      assert (u_pileup.replay_active_q == live_at(DensityAge + 1, DensityAge + ReplayRows));
      assert (u_pileup.read_valid_q == live_at(DensityAge + 2, DensityAge + ReplayRows + 1));
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i]) begin
          if (32'(age[i]) <= NumPhi) begin
            assert (u_pileup.row_q.first == (age[i] == AgeWidth'(1)));
            assert (u_pileup.row_q.last == (32'(age[i]) == NumPhi));
          end
          if (32'(age[i]) <= DensityAge) begin
            assert (u_pileup.event_tag_q == tags[i]);
          end
          if (32'(age[i]) > DensityAge) begin
            assert (u_pileup.replay_tag_q == tags[i]);
          end
          if (32'(age[i]) > DensityAge && 32'(age[i]) <= DensityAge + ReplayRows) begin
            assert (32'(u_pileup.replay_index_q) == 32'(age[i]) - DensityAge - 1);
          end
          if (32'(age[i]) > DensityAge + 1 && 32'(age[i]) <= DensityAge + ReplayRows + 1) begin
            assert (32'(u_pileup.read_index_q) == 32'(age[i]) - DensityAge - 2);
          end
        end
      end
    end
  end

endmodule
