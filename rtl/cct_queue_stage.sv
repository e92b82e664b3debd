// Candidate rows waiting for push slots, drained oldest row first.
module cct_queue_stage #(
    parameter int unsigned Rows = 8,
    parameter int unsigned Items = 8,
    parameter int unsigned ListLength = 40,
    parameter int unsigned KeyWidth = 7,
    parameter int unsigned ElementWidth = 6,
    parameter int unsigned MaxTotal = 2880,
    localparam int unsigned ItemWidth = KeyWidth + ElementWidth,
    localparam int unsigned LengthWidth = $clog2(ListLength + 1),
    localparam int unsigned TakeWidth = $clog2(Items + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     row_valid_i,
    input  logic [   KeyWidth-1:0]                   row_key_i,
    input  logic [LengthWidth-1:0]                   row_length_i,
    input  logic [ ListLength-1:0][ElementWidth-1:0] row_list_i,
    input  logic [  TakeWidth-1:0]                   take_i,
    output logic [  TakeWidth-1:0]                   item_count_o,
    output logic [      Items-1:0][   ItemWidth-1:0] items_o,
    output logic                                     busy_o
);

  localparam int unsigned PosWidth = $clog2(MaxTotal + 1);
  localparam int unsigned SlotWidth = $clog2(Rows);
  localparam int unsigned AvailWidth = $clog2(Rows * ListLength + 1);

  // Items of all rows of an event are numbered in push order. A row holds the positions from
  // its first_q up to, not including, its last_q.
  logic [      Rows-1:0]                                    live_q;  // row has items left
  logic [ SlotWidth-1:0]                                    tail_q;
  logic [  PosWidth-1:0]                                    next_q;  // next position to push
  logic [  PosWidth-1:0]                                    end_q;  // position after the newest row
  logic [AvailWidth-1:0]                                    avail_q;  // end_q - next_q
  logic [      Rows-1:0][   KeyWidth-1:0]                   key_q;
  logic [      Rows-1:0][   PosWidth-1:0]                   first_q;
  logic [      Rows-1:0][   PosWidth-1:0]                   last_q;
  logic [      Rows-1:0][LengthWidth-1:0]                   length_q;
  logic [      Rows-1:0][ ListLength-1:0][ElementWidth-1:0] list_q;

  // ADMISSION
  logic                                                     full;
  logic                                                     accept;
  logic [AvailWidth-1:0]                                    avail;
  logic [ TakeWidth-1:0]                                    take;

  assign full         = &live_q;
  assign accept       = row_valid_i && !full;
  assign avail        = avail_q + (accept ? AvailWidth'(row_length_i) : '0);
  assign take         = (AvailWidth'(take_i) < avail) ? take_i : TakeWidth'(avail);

  assign item_count_o = take;
  assign busy_o       = avail_q != '0;

  // ITEM WINDOW
  // Items next_q to next_q + Items - 1, whether or not the budget takes them.
  logic [Rows-1:0][PosWidth:0] offset;

  always_comb begin
    for (int k = 0; k < Rows; k++) begin
      offset[k] = {1'b0, next_q} - {1'b0, first_q[k]};
    end

    for (int m = 0; m < Items; m++) begin
      logic [  PosWidth:0] index;
      logic [AvailWidth:0] fresh;

      items_o[m] = '0;

      for (int k = 0; k < Rows; k++) begin
        index = offset[k] + (PosWidth + 1)'(m);
        if (live_q[k] && !index[PosWidth] && index < (PosWidth + 1)'(length_q[k])) begin
          items_o[m] = items_o[m] | {key_q[k], list_q[k][index[LengthWidth-1:0]]};
        end
      end

      fresh = (AvailWidth + 1)'(m) - {1'b0, avail_q};
      if (accept && !fresh[AvailWidth] && fresh < (AvailWidth + 1)'(row_length_i)) begin
        items_o[m] = items_o[m] | {row_key_i, row_list_i[fresh[LengthWidth-1:0]]};
      end
    end
  end

  // ROW STATE
  logic [Rows-1:0] live_next;

  always_comb begin
    for (int k = 0; k < Rows; k++) begin
      logic [PosWidth-1:0] remaining;
      remaining    = last_q[k] - next_q;
      live_next[k] = live_q[k] && remaining > PosWidth'(take);
    end
    if (accept) begin
      live_next[tail_q] = avail > AvailWidth'(take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      tail_q  <= '0;
      next_q  <= '0;
      end_q   <= '0;
      avail_q <= '0;
    end else if (flush_i) begin
      live_q  <= '0;
      tail_q  <= '0;
      next_q  <= '0;
      end_q   <= '0;
      avail_q <= '0;
    end else begin
      live_q  <= live_next;
      next_q  <= next_q + PosWidth'(take);
      avail_q <= avail - AvailWidth'(take);
      if (accept) begin
        tail_q <= tail_q + 1'b1;
        end_q  <= end_q + PosWidth'(row_length_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      key_q[tail_q]    <= row_key_i;
      first_q[tail_q]  <= end_q;
      last_q[tail_q]   <= end_q + PosWidth'(row_length_i);
      length_q[tail_q] <= row_length_i;
      list_q[tail_q]   <= row_list_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Rows == (1 << SlotWidth))
    else $fatal(1, "staging rows must be a power of two");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(avail_q) == 32'(end_q - next_q))
  else $error("staging item count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (avail_q == '0) == (live_q == '0))
  else $error("staging rows and items disagree");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> row_length_i != '0)
  else $error("empty row offered to staging");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take <= take_i)
  else $error("staging pushed beyond its budget");
`endif

endmodule
