// Full-width 9x9 window sums of the replay stream, one centre row per cycle.
module cct_jet_window
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 40,
    localparam int unsigned IndexWidth = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               in_valid_i,
    input logic [IndexWidth-1:0]              in_index_i,  // replay index 0 to 87
    input logic [    NumEta-1:0][EtWidth-1:0] in_et_i,
    input logic [    NumEta-1:0]              in_sat_i,

    output logic                                   out_valid_o,
    output logic [IndexWidth-1:0]                  out_index_o,  // replay index of the centre row
    output logic [    NumEta-1:0][JetSumWidth-1:0] out_sum_o,
    output logic [    NumEta-1:0]                  out_sat_o
);

  // SIZES
  localparam int unsigned Span = 2 * JetHalf + 1;
  localparam int unsigned ThirdWidth = EtWidth + 2;  // three towers
  localparam int unsigned RowSumWidth = EtWidth + 4;  // nine towers
  localparam int unsigned LineDepth = Span;
  localparam int unsigned PointerWidth = $clog2(LineDepth);
  localparam int unsigned ThirdCount = NumEta + 2;  // eta -1 to NumEta

  typedef logic [NumEta-1:0][RowSumWidth-1:0] row_sums_t;

  // THIRDS
  // Sums of three towers at eta -1 to NumEta, so the nine-tower sum is three of them.
  function automatic logic [EtWidth-1:0] et_at(logic [NumEta-1:0][EtWidth-1:0] row, int eta);
    if (eta >= 0 && eta < int'(NumEta)) begin
      return row[eta];
    end
    return '0;
  endfunction

  function automatic logic sat_at(logic [NumEta-1:0] row, int eta);
    if (eta >= 0 && eta < int'(NumEta)) begin
      return row[eta];
    end
    return 1'b0;
  endfunction

  logic                                  third_valid_q;
  logic [IndexWidth-1:0]                 third_index_q;
  logic [ThirdCount-1:0][ThirdWidth-1:0] third_q;
  logic [ThirdCount-1:0]                 third_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      third_valid_q <= 1'b0;
    end else begin
      third_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      third_index_q <= in_index_i;
      for (int slot = 0; slot < int'(ThirdCount); slot++) begin
        third_q[slot] <= ThirdWidth'(et_at(
            in_et_i, slot - 2
        )) + ThirdWidth'(et_at(
            in_et_i, slot - 1
        )) + ThirdWidth'(et_at(
            in_et_i, slot
        ));
        third_sat_q[slot] <= sat_at(
            in_sat_i, slot - 2
        ) || sat_at(
            in_sat_i, slot - 1
        ) || sat_at(
            in_sat_i, slot
        );
      end
    end
  end

  // ROW SUMS
  function automatic logic [ThirdWidth-1:0] third_at(logic [ThirdCount-1:0][ThirdWidth-1:0] thirds,
                                                     int eta);
    if (eta >= -1 && eta <= int'(NumEta)) begin
      return thirds[eta+1];
    end
    return '0;
  endfunction

  function automatic logic third_sat_at(logic [ThirdCount-1:0] sats, int eta);
    if (eta >= -1 && eta <= int'(NumEta)) begin
      return sats[eta+1];
    end
    return 1'b0;
  endfunction

  logic                       row_valid_q;
  logic      [IndexWidth-1:0] row_index_q;
  row_sums_t                  row_sum_q;
  logic      [    NumEta-1:0] row_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= third_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (third_valid_q) begin
      row_index_q <= third_index_q;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        row_sum_q[eta] <= RowSumWidth'(third_at(
            third_q, eta - 3
        )) + RowSumWidth'(third_at(
            third_q, eta
        )) + RowSumWidth'(third_at(
            third_q, eta + 3
        ));
        row_sat_q[eta] <= third_sat_at(
            third_sat_q, eta - 3
        ) || third_sat_at(
            third_sat_q, eta
        ) || third_sat_at(
            third_sat_q, eta + 3
        );
      end
    end
  end

  // LINE BUFFERS
  // Nine rows of row sums. The slot that the next row will take still holds the row nine
  // back, which leaves the column sum as that row enters it.
  logic      [PointerWidth-1:0] line_pointer_q;
  logic      [PointerWidth-1:0] line_pointer_next;
  logic      [PointerWidth-1:0] line_read_addr;
  row_sums_t                    line_leaving;

  function automatic logic [PointerWidth-1:0] pointer_step(logic [PointerWidth-1:0] pointer);
    return (32'(pointer) == LineDepth - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign line_pointer_next = row_valid_q ? pointer_step(line_pointer_q) : line_pointer_q;
  assign line_read_addr    = line_pointer_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pointer_q <= '0;
    end else begin
      line_pointer_q <= line_pointer_next;
    end
  end

  cct_ram_1r1w #(
      .Depth(LineDepth),
      .Width(NumEta * RowSumWidth)
  ) u_lines (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (row_valid_q),
      .wr_addr_i(line_pointer_q),
      .wr_data_i(row_sum_q),
      .rd_en_i  (third_valid_q),
      .rd_addr_i(line_read_addr),
      .rd_data_o(line_leaving)
  );

  // COLUMN SUMS
  // The running sum restarts on replay index 0 and subtracts only rows of its own event.
  logic                                   restart;
  logic                                   subtract;
  logic [    NumEta-1:0][JetSumWidth-1:0] column_q;
  logic [      Span-2:0][     NumEta-1:0] sat_history_q;
  logic [    NumEta-1:0]                  window_sat;
  logic                                   out_valid_q;
  logic [IndexWidth-1:0]                  out_index_q;
  logic [    NumEta-1:0]                  out_sat_q;

  assign restart  = row_index_q == '0;
  assign subtract = 32'(row_index_q) >= Span;

  always_comb begin
    window_sat = row_sat_q;
    for (int row = 0; row < int'(Span) - 1; row++) begin
      window_sat = window_sat | sat_history_q[row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= row_valid_q && 32'(row_index_q) >= Span - 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        column_q[eta] <= (restart ? '0 : column_q[eta]) + JetSumWidth'(row_sum_q[eta]) -
            (subtract ? JetSumWidth'(line_leaving[eta]) : '0);
      end
      sat_history_q <= {sat_history_q[Span-3:0], row_sat_q};
      out_index_q   <= row_index_q - IndexWidth'(JetHalf);
      out_sat_q     <= window_sat;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_index_o = out_index_q;
  assign out_sum_o   = column_q;
  assign out_sat_o   = out_sat_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && 32'(in_index_i) != ReplayRows - 1 |=> in_valid_i && in_index_i == $past(
      in_index_i
  ) + 1'b1)
  else $error("replay rows of one event not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_index_i != '0 |-> $past(
      in_valid_i
  ))
  else $error("replay starts at index %0d", in_index_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> 32'(in_index_i) < ReplayRows)
  else $error("replay index %0d out of range", in_index_i);
`endif

endmodule
