// Proof harness of one sweep pass: event order and the fixed offset of the pass rows.
module cct_sweep_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4,
    parameter int unsigned Pass   = 0,  // numbered from zero, as in the top level
    parameter int unsigned Offset = 44  // first input row to first output row
) (
    input logic                    clk_i,
    input logic                    start_i,
    input cct_label_t [NumEta-1:0] tower_i,
    input cct_label_t [NumEta-1:0] seam_i,
    input cct_tag_t                tag_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);
  localparam bit Forward = Pass % 2 == 0;
  localparam int unsigned BreakRow = sweep_break(Pass);
  localparam bit Buffered = Pass != 3;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + NumPhi + 1);
  localparam int unsigned ReadStart = Offset - 3;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // INPUT ROWS AND REFERENCE
  // 72 rows in the pass's order from its break row.
  logic                                 in_valid;
  logic                                 in_first;
  logic                                 in_last;
  logic     [        6:0]               in_index;
  row_t                                 in_row;
  row_t                                 in_seam;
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
      .OutRows(NumPhi),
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
      .index_o       (in_index),
      .phi_o         (),
      .expect_valid_o(expect_valid),
      .expect_first_o(expect_first),
      .expect_last_o (expect_last),
      .expect_tag_o  (expect_tag),
      .live_o        (live),
      .age_o         (age),
      .tags_o        (tags)
  );

  always_comb begin
    in_row = '0;
    in_row.first = in_first;
    in_row.last = in_last;
    in_row.phi   = Forward ? phi_t'((BreakRow + 32'(in_index)) % NumPhi) :
        phi_t'((BreakRow + NumPhi - 32'(in_index)) % NumPhi);
    in_row.tower = tower_i;
    in_seam = '0;
    in_seam.tower = seam_i;
  end

  // UNIT
  logic     out_valid;
  row_t     out_row;
  cct_tag_t out_tag;

  cct_sweep #(
      .Cfg      (Cfg),
      .row_t    (row_t),
      .Forward  (Forward),
      .BreakRow (BreakRow),
      .NextBreak(sweep_break(Pass + 1)),
      .UseSeam  (Pass != 0),
      .Buffered (Buffered)
  ) u_sweep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_row_i   (in_row),
      .in_tag_i   (tag_i),
      .in_seam_i  (in_seam),
      .out_valid_o(out_valid),
      .out_row_o  (out_row),
      .out_tag_o  (out_tag),
      .out_seam_o ()
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Every event once, in order, at a fixed offset, with its own tag on the first row
      assert (out_valid == expect_valid);
      if (out_valid) begin
        assert (out_row.first == expect_first);
        assert (out_row.last == expect_last);
      end
      if (out_valid && out_row.first) begin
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
      assert (u_sweep.in_q_valid == live_at(1, NumPhi));
      assert (u_sweep.in_q_first == live_at(1, 1));
      assert (u_sweep.loop_valid == live_at(2, NumPhi + 1));
      assert (u_sweep.loop_first == live_at(2, 2));
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i] && 32'(age[i]) < SlotCycles) begin
          assert (u_sweep.tag_q == tags[i]);
        end
      end
    end
  end

  if (Buffered) begin : g_buffered
    always_comb begin
      if (rst_ni) begin
        assert (u_sweep.g_buffered.lead_active == live_at(3, ReadStart + 1));
        assert (u_sweep.g_buffered.rd_active == live_at(ReadStart + 2, ReadStart + NumPhi + 1));
        for (int i = 0; i < int'(Entries); i++) begin
          if (live[i] && age[i] >= AgeWidth'(3) && 32'(age[i]) <= ReadStart + 1) begin
            assert (32'(u_sweep.g_buffered.lead_count) == 32'(age[i]) - 2);
          end
          if (live[i] && 32'(age[i]) >= ReadStart + 2 && 32'(age[i]) <= ReadStart + NumPhi + 1) begin
            assert (32'(u_sweep.g_buffered.rd_pos) == 32'(age[i]) - ReadStart - 2);
          end
        end
      end
    end
  end

endmodule
