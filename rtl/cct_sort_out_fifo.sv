// Output FIFO of the frame stream, with an output and a skid register in front of its RAM.
module cct_sort_out_fifo #(
    parameter int unsigned Depth = 80,
    parameter int unsigned Width = 129,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] push_data_i,
    output logic [CountWidth-1:0] level_o,      // beats held next cycle, before any push
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o
);

  // STATE
  logic [ AddrWidth-1:0] wr_addr_q;
  logic [ AddrWidth-1:0] rd_addr_q;
  logic [CountWidth-1:0] stored_q;  // in the RAM and not yet read
  logic [CountWidth-1:0] held_q;  // not yet accepted downstream
  logic                  fetch_q;  // RAM read data is valid this cycle
  logic                  skid_valid_q;
  logic [     Width-1:0] skid_data_q;
  logic                  out_valid_q;
  logic [     Width-1:0] out_data_q;
  logic [     Width-1:0] ram_data;

  // HANDSHAKE
  logic                  pop;
  logic                  out_free;
  logic [           1:0] staged;  // output and skid entries next cycle, before a bypass
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;

  assign pop       = out_valid_q && out_ready_i;
  assign out_free  = !out_valid_q || out_ready_i;
  assign staged    = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(fetch_q) - 2'(pop);

  // A push skips the RAM when the RAM holds nothing older and the output or skid register has room
  // after this cycle's pop and read data. It takes the skid register when it lands behind another
  // entry, because through the RAM it would reach the output register a cycle after that entry
  // had left.
  assign bypass    = push_i && stored_q == '0 && staged < 2'd2;
  assign ram_write = push_i && !bypass;

  // A read is started only when the output and skid registers can take its data next cycle. The
  // skid register is therefore always empty when read data arrives.
  assign ram_read  = stored_q != '0 && staged < 2'd2;

  assign level_o   = held_q - CountWidth'(pop);

  // STORAGE
  cct_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_write),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(ram_data)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      stored_q  <= '0;
      held_q    <= '0;
      fetch_q   <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_addr_q <= (wr_addr_q == AddrWidth'(Depth - 1)) ? '0 : wr_addr_q + 1'b1;
      end
      if (ram_read) begin
        rd_addr_q <= (rd_addr_q == AddrWidth'(Depth - 1)) ? '0 : rd_addr_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      held_q   <= held_q + CountWidth'(push_i) - CountWidth'(pop);
      fetch_q  <= ram_read;
    end
  end

  // OUTPUT AND SKID REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= staged != '0 || bypass;
      skid_valid_q <= staged == 2'd2 || (bypass && staged == 2'd1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (fetch_q) begin
        out_data_q <= ram_data;
      end else if (bypass) begin
        out_data_q <= push_data_i;
      end
    end

    if (fetch_q && !out_free) begin
      skid_data_q <= ram_data;
    end else if (bypass && staged == 2'd1) begin
      skid_data_q <= push_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> level_o < CountWidth'(Depth))
  else $error("push into a full output FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q == stored_q + CountWidth'(fetch_q) + CountWidth'(skid_valid_q) + CountWidth'(out_valid_q))
  else $error("output FIFO count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_q |-> !skid_valid_q)
  else $error("RAM data arrived with the skid register full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("stream beat changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_q != '0 |-> 32'(out_valid_q) + 32'(skid_valid_q) + 32'(fetch_q) == 2)
  else $error("output FIFO RAM holds beats with room ahead of them");

  // No bubble
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (held_q != '0))
  else $error("output FIFO holds a beat that it does not offer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i || level_o != '0 |=> out_valid_o)
  else $error("beat held in the output FIFO not offered in the next cycle");
`endif

endmodule
