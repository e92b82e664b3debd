// Proof harness of the calibration stage: event order and the fixed offset of the tag.
module cct_calib_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                        clk_i,
    input logic                        start_i,
    input cct_raw_tower_t [NumEta-1:0] tower_i,
    input cct_tag_t                    tag_i,
    input logic                        tbl_wr_en_i,
    input logic           [      11:0] tbl_wr_addr_i,
    input logic           [      31:0] tbl_wr_data_i,
    input logic           [       3:0] tbl_wr_strb_i,
    input logic                        copy_now_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);
  localparam int unsigned Offset = CalibLatency;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_raw_tower_t [NumEta-1:0] tower;
  } in_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_tower_t [NumEta-1:0] tower;
  } out_row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ALIGNED ROWS AND REFERENCE
  logic     in_valid;
  logic     in_first;
  logic     in_last;
  phi_t     in_phi;
  in_row_t  in_row;
  logic     expect_valid;
  logic     expect_first;
  logic     expect_last;
  cct_tag_t expect_tag;

  cct_row_order #(
      .Rows   (NumPhi),
      .Offset (Offset),
      .OutRows(NumPhi),
      .Entries(2),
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
      .live_o        (),
      .age_o         (),
      .tags_o        ()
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

  cct_calib #(
      .Cfg(Cfg)
  ) u_calib (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid),
      .in_row_i     (in_row),
      .in_tag_i     (tag_i),
      .out_valid_o  (out_valid),
      .out_row_o    (out_row),
      .out_tag_o    (out_tag),
      .tbl_wr_en_i  (tbl_wr_en_i),
      .tbl_wr_addr_i(tbl_wr_addr_i),
      .tbl_wr_data_i(tbl_wr_data_i),
      .tbl_wr_strb_i(tbl_wr_strb_i),
      .tbl_rd_en_i  (1'b0),
      .tbl_rd_addr_i('0),
      .tbl_rd_data_o(),
      .copy_now_i   (copy_now_i),
      .copy_done_o  ()
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Every event once, in order, with its own tag, three cycles after its first row
      assert (out_valid == expect_valid);
      if (out_valid) begin
        assert (out_row.first == expect_first);
        assert (out_row.last == expect_last);
        assert (out_tag == expect_tag);
      end
    end
  end

endmodule
