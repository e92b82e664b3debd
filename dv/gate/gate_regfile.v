// Behavioural model of a one-read, one-write register file macro for gate-level runs.
`timescale 1ns / 1ps
module gate_regfile #(
    parameter integer Depth     = 32,
    parameter integer Width     = 46,
    parameter integer AddrWidth = 5
) (
    input  wire                 rclk,
    input  wire                 ren_in,
    input  wire [AddrWidth-1:0] raddr_in,
    output reg  [    Width-1:0] rdata_out,
    input  wire                 wclk,
    input  wire                 wen_in,
    input  wire [AddrWidth-1:0] waddr_in,
    input  wire [    Width-1:0] wdata_in,
    input  wire [    Width-1:0] wmask_in
);

  // STORAGE
  // Contents and read data start unknown and nothing clears them.
  reg     [Width-1:0] mem  [0:Depth-1];
  integer             word;

  // WRITE
  // An unknown enable or address spoils every word, because the write may have gone anywhere.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < Depth; word = word + 1) mem[word] <= {Width{1'bx}};
    end
  end

  // READ
  // The read data holds while ren_in is low, and a read of the word being written returns the
  // old contents. These match the behavioural array of the RAM wrapper.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {Width{1'bx}};
    end
  end

endmodule
