// Full-width 9x9 window sums and peak keys of the replay stream, one centre row per cycle.
module cct_jet_window
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  in_valid_i,
    input logic [RowIndexWidth-1:0]              in_index_i,  // replay index 0 to 87
    input logic [       NumEta-1:0][EtWidth-1:0] in_et_i,
    input logic [       NumEta-1:0]              in_sat_i,

    output logic                             out_valid_o,
    output logic         [RowIndexWidth-1:0] out_index_o,  // replay index of the centre row
    output cct_jet_key_t [       NumEta-1:0] out_key_o,
    output logic         [       NumEta-1:0] out_sat_o
);

  // SIZES
  localparam int unsigned Span = 2 * JetHalf + 1;
  localparam int unsigned ThirdWidth = EtWidth + 2;  // three towers
  localparam int unsigned RowSumWidth = EtWidth + 4;  // nine towers
  localparam int unsigned LineDepth = Span;
  localparam int unsigned PointerWidth = $clog2(LineDepth);
  localparam int unsigned ThirdCount = NumEta + 2;  // eta -1 to NumEta
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;

  typedef logic [NumEta-1:0][RowSumWidth-1:0] row_sums_t;

  typedef struct packed {
    logic [RowSumWidth-1:0] sum;
    et_t                    et;
  } line_entry_t;

  typedef line_entry_t [NumEta-1:0] line_row_t;

  typedef struct packed {
    logic [RowSumWidth-1:0] others;  // row sum without the centre
    et_t                    et;
  } centre_entry_t;

  typedef centre_entry_t [NumEta-1:0] centre_row_t;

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

  logic                                     third_valid_q;
  logic [RowIndexWidth-1:0]                 third_index_q;
  logic [   ThirdCount-1:0][ThirdWidth-1:0] third_q;
  logic [   ThirdCount-1:0]                 third_sat_q;
  logic [       NumEta-1:0][   EtWidth-1:0] third_et_q;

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
      third_et_q    <= in_et_i;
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

  logic                                       row_valid_q;
  logic      [RowIndexWidth-1:0]              row_index_q;
  row_sums_t                                  row_sum_q;
  logic      [       NumEta-1:0]              row_sat_q;
  logic      [       NumEta-1:0][EtWidth-1:0] row_et_q;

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
      row_et_q    <= third_et_q;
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
  // Nine rows of row sums and single towers. The slot that the next row will take still holds
  // the row nine back, which leaves the column sums as that row enters them.
  logic      [PointerWidth-1:0] line_pointer_q;
  logic      [PointerWidth-1:0] line_pointer_next;
  logic      [PointerWidth-1:0] line_read_addr;
  line_row_t                    line_entering;
  line_row_t                    line_leaving;

  always_comb begin
    for (int eta = 0; eta < int'(NumEta); eta++) begin
      line_entering[eta].sum = row_sum_q[eta];
      line_entering[eta].et  = row_et_q[eta];
    end
  end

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
      .Width($bits(line_row_t))
  ) u_lines (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (row_valid_q),
      .wr_addr_i(line_pointer_q),
      .wr_data_i(line_entering),
      .rd_en_i  (third_valid_q),
      .rd_addr_i(line_read_addr),
      .rd_data_o(line_leaving)
  );

  // CENTRE ROWS
  centre_row_t [JetHalf-1:0] centre_history_q;
  centre_row_t               centre;

  assign centre = centre_history_q[JetHalf-1];

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        centre_history_q[0][eta].others <= row_sum_q[eta] - RowSumWidth'(row_et_q[eta]);
        centre_history_q[0][eta].et     <= row_et_q[eta];
      end
      for (int row = 1; row < int'(JetHalf); row++) begin
        centre_history_q[row] <= centre_history_q[row-1];
      end
    end
  end

  // COLUMN SUMS
  // The running sums restart on replay index 0 and subtract only rows of their own event.
  logic                                        restart;
  logic                                        subtract;
  logic [       NumEta-1:0][  JetSumWidth-1:0] column_q;
  logic [       NumEta-1:0][  RowSumWidth-1:0] tower_column_q;  // nine single towers per eta
  logic [       NumEta-1:0][  RowSumWidth-1:0] tower_column_next;
  logic [       NumEta-1:0][JetCrossWidth-1:0] cross_q;
  logic [       NumEta-1:0][      EtWidth-1:0] centre_et_q;
  logic [RowIndexWidth-1:0]                    centre_index;
  logic                                        row_bit;
  logic                                        row_bit_q;
  logic [         Span-2:0][       NumEta-1:0] sat_history_q;
  logic [       NumEta-1:0]                    window_sat;
  logic                                        out_valid_q;
  logic [RowIndexWidth-1:0]                    out_index_q;
  logic [       NumEta-1:0]                    out_sat_q;

  // Centre rows 0 to 3 come twice in the replay, after the first halo and in the last one.
  assign centre_index = row_index_q - RowIndexWidth'(JetHalf);
  assign row_bit = (32'(centre_index) >= HaloRows && 32'(centre_index) < HaloRows + JetKeyRows) ||
      (32'(centre_index) >= HaloRows + NumPhi &&
       32'(centre_index) < HaloRows + NumPhi + JetKeyRows);

  assign restart = row_index_q == '0;
  assign subtract = 32'(row_index_q) >= Span;

  always_comb begin
    for (int eta = 0; eta < int'(NumEta); eta++) begin
      tower_column_next[eta] = (restart ? '0 : tower_column_q[eta]) + RowSumWidth'(row_et_q[eta]) -
          (subtract ? RowSumWidth'(line_leaving[eta].et) : '0);
    end
  end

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
            (subtract ? JetSumWidth'(line_leaving[eta].sum) : '0);
        tower_column_q[eta] <= tower_column_next[eta];
        cross_q[eta] <= JetCrossWidth'(tower_column_next[eta]) + JetCrossWidth'(centre[eta].others);
        centre_et_q[eta] <= centre[eta].et;
      end
      sat_history_q <= {sat_history_q[Span-3:0], row_sat_q};
      out_index_q   <= centre_index;
      row_bit_q     <= row_bit;
      out_sat_q     <= window_sat;
    end
  end

  always_comb begin
    for (int eta = 0; eta < int'(NumEta); eta++) begin
      out_key_o[eta].sum       = column_q[eta];
      out_key_o[eta].centre    = centre_et_q[eta];
      out_key_o[eta].cross_sum = cross_q[eta];
      out_key_o[eta].row_bit   = row_bit_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_index_o = out_index_q;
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

  // Centre within cross and window
  for (genvar eta = 0; eta < NumEta; eta++) begin : g_key_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o |-> JetSumWidth'(out_key_o[eta].centre) <=
        JetSumWidth'(out_key_o[eta].cross_sum) &&
        JetSumWidth'(out_key_o[eta].cross_sum) <= out_key_o[eta].sum)
    else $error("key parts out of order at eta %0d", eta);
  end
`endif

endmodule
