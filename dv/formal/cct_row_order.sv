// Input rows of a proof and the event stream expected from the unit under them.
module cct_row_order
  import cct_pkg::*;
#(
    parameter int unsigned Rows = 72,  // input rows per event
    parameter int unsigned HaloRows = 0,  // rows ahead of row 0, the last rows of the ring
    parameter int unsigned Offset = 3,  // first input row to first output row
    parameter int unsigned OutRows = 72,  // output rows per event
    parameter int unsigned Entries = 2,  // events in flight, a power of two from 2
    parameter int unsigned Slot = 90,
    parameter type tag_t = logic,
    localparam int unsigned IndexWidth = $clog2(Rows),
    localparam int unsigned AgeWidth = $clog2(Offset + OutRows + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,  // free, the next event's first row
    input tag_t tag_i,

    output logic                  valid_o,
    output logic                  first_o,
    output logic                  last_o,
    output logic [IndexWidth-1:0] index_o,
    output phi_t                  phi_o,

    output logic                             expect_valid_o,
    output logic                             expect_first_o,
    output logic                             expect_last_o,
    output tag_t                             expect_tag_o,
    output logic [Entries-1:0]               live_o,
    output logic [Entries-1:0][AgeWidth-1:0] age_o,
    output tag_t [Entries-1:0]               tags_o
);

  localparam int unsigned GapWidth = $clog2(Slot + 1);

  // INPUT ROWS
  logic [GapWidth-1:0] since;

  cct_row_source #(
      .Rows(Rows),
      .Slot(Slot)
  ) u_source (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_i),
      .valid_o(valid_o),
      .first_o(first_o),
      .last_o (last_o),
      .index_o(index_o),
      .since_o(since)
  );

  if (HaloRows == 0) begin : g_rows
    assign phi_o = phi_t'(index_o);
  end else begin : g_halo
    always_comb begin
      if (32'(index_o) < HaloRows) begin
        phi_o = phi_t'(32'(index_o) + NumPhi - HaloRows);
      end else if (32'(index_o) < HaloRows + NumPhi) begin
        phi_o = phi_t'(32'(index_o) - HaloRows);
      end else begin
        phi_o = phi_t'(32'(index_o) - HaloRows - NumPhi);
      end
    end
  end

  // EXPECTED OUTPUT
  cct_order_ref #(
      .Offset (Offset),
      .Rows   (OutRows),
      .Entries(Entries),
      .Slot   (Slot),
      .tag_t  (tag_t)
  ) u_ref (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_first_i(first_o),
      .in_tag_i  (tag_i),
      .since_i   (since),
      .valid_o   (expect_valid_o),
      .first_o   (expect_first_o),
      .last_o    (expect_last_o),
      .tag_o     (expect_tag_o),
      .live_o    (live_o),
      .age_o     (age_o),
      .tags_o    (tags_o)
  );

endmodule
