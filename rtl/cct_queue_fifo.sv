// Circular buffer of tower addresses taking up to one write per bank in each cycle.
module cct_queue_fifo #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 13,
    parameter int unsigned Ports = 8,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PortCountWidth = $clog2(Ports + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    input  logic                                 rd_i,
    input  logic [PortCountWidth-1:0]            wr_count_i,
    input  logic [         Ports-1:0][Width-1:0] wr_data_i,
    output logic [         Width-1:0]            head_o,
    output logic [    CountWidth-1:0]            count_o
);

  localparam int unsigned BankWidth = $clog2(Ports);
  localparam int unsigned Rows = Depth / Ports;

  // POINTERS
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrWidth'(wr_count_i);
      rd_ptr_q <= rd_ptr_q + PtrWidth'(rd_i);
      count_q  <= count_q + CountWidth'(wr_count_i) - CountWidth'(rd_i);
    end
  end

  assign count_o = count_q;

  // BANKS
  // Entry n sits in bank n mod Ports, so the writes of one cycle land in distinct banks.
  logic [Ports-1:0][Width-1:0] bank_head;

  for (genvar b = 0; b < Ports; b++) begin : g_bank
    logic [              Rows-1:0][Width-1:0] words_q;
    logic [         BankWidth-1:0]            slot;
    logic [           BankWidth:0]            column;
    logic [PtrWidth-BankWidth-1:0]            row;

    assign slot   = BankWidth'(b) - wr_ptr_q[BankWidth-1:0];
    assign column = {1'b0, wr_ptr_q[BankWidth-1:0]} + {1'b0, slot};
    assign row    = wr_ptr_q[PtrWidth-1:BankWidth] + (PtrWidth - BankWidth)'(column[BankWidth]);

    always_ff @(posedge clk_i) begin
      if (PortCountWidth'(slot) < wr_count_i) begin
        words_q[row] <= wr_data_i[slot];
      end
    end

    assign bank_head[b] = words_q[rd_ptr_q[PtrWidth-1:BankWidth]];
  end

  assign head_o = bank_head[rd_ptr_q[BankWidth-1:0]];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Ports == (1 << BankWidth) && Depth == Rows * Ports && Rows >= 2)
    else $fatal(1, "depth must be a power-of-two multiple of the write ports");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |-> count_q != '0)
  else $error("read from an empty buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) + 32'(wr_count_i) <= Depth + 32'(rd_i))
  else $error("write beyond the buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_count_i) <= Ports)
  else $error("more writes than ports");
`endif

endmodule
