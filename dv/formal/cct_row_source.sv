// Row stream of a proof: events of consecutive rows, first rows at least one slot apart.
module cct_row_source #(
    parameter int unsigned Rows = 72,
    parameter int unsigned Slot = 90,
    localparam int unsigned IndexWidth = $clog2(Rows),
    localparam int unsigned GapWidth = $clog2(Slot + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,  // free, the next event's first row

    output logic                  valid_o,
    output logic                  first_o,
    output logic                  last_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [  GapWidth-1:0] since_o
);

  logic                  active_q;
  logic [IndexWidth-1:0] index_q;
  logic [  GapWidth-1:0] since_q;  // cycles since the last first row, saturating at the slot

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      index_q  <= '0;
      since_q  <= GapWidth'(Slot);
    end else begin
      if (start_i) begin
        active_q <= Rows > 1;
        index_q  <= IndexWidth'(1);
        since_q  <= GapWidth'(1);
      end else begin
        if (active_q) begin
          active_q <= 32'(index_q) != Rows - 1;
          index_q  <= (32'(index_q) == Rows - 1) ? '0 : index_q + 1'b1;
        end
        if (since_q < GapWidth'(Slot)) begin
          since_q <= since_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!start_i || since_q >= GapWidth'(Slot));
    end else begin
      assume (!start_i);
    end
  end

  assign valid_o = start_i || active_q;
  assign first_o = start_i;
  assign index_o = start_i ? '0 : index_q;
  assign last_o  = valid_o && 32'(index_o) == Rows - 1;
  assign since_o = since_q;

  // Invariants for the induction
  always_comb begin
    if (rst_ni) begin
      assert (!active_q || 32'(since_q) == 32'(index_q));
      assert (active_q || index_q == '0);
      assert (since_q != '0);
      assert (active_q == (32'(since_q) < Rows));
    end
  end

endmodule
