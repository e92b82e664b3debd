// Expected event stream of a stage with a fixed offset from its input to its output.
module cct_order_ref #(
    parameter int unsigned Offset = 3,  // first input row to first output row
    parameter int unsigned Rows = 72,  // output rows per event
    parameter int unsigned Entries = 2,  // events in flight, a power of two from 2
    parameter int unsigned Slot = 90,
    parameter type tag_t = logic,
    localparam int unsigned AgeWidth = $clog2(Offset + Rows + 1),
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned GapWidth = $clog2(Slot + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_first_i,
    input tag_t in_tag_i,
    input logic [GapWidth-1:0] since_i,  // cycles since the last first row, saturating at the slot

    output logic                             valid_o,
    output logic                             first_o,
    output logic                             last_o,
    output tag_t                             tag_o,
    output logic [Entries-1:0]               live_o,
    output logic [Entries-1:0][AgeWidth-1:0] age_o,
    output tag_t [Entries-1:0]               tags_o
);

  localparam int unsigned LastAge = Offset + Rows - 1;

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [IndexWidth-1:0] index_t;

  // EVENTS IN FLIGHT
  logic   [Entries-1:0] live_q;
  age_t   [Entries-1:0] age_q;
  tag_t   [Entries-1:0] tag_q;
  index_t               head_q;
  index_t               tail_q;
  logic                 retire;

  assign retire = live_q[head_q] && age_q[head_q] == age_t'(LastAge);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      age_q  <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int i = 0; i < int'(Entries); i++) begin
        if (live_q[i]) begin
          age_q[i] <= age_q[i] + age_t'(1);
        end
      end
      if (retire) begin
        live_q[head_q] <= 1'b0;
        age_q[head_q]  <= '0;
        head_q         <= head_q + index_t'(1);
      end
      if (in_first_i) begin
        live_q[tail_q] <= 1'b1;
        age_q[tail_q]  <= age_t'(1);
        tail_q         <= tail_q + index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_first_i) begin
      tag_q[tail_q] <= in_tag_i;
    end
  end

  // EXPECTED OUTPUT
  assign valid_o = live_q[head_q] && age_q[head_q] >= age_t'(Offset);
  assign first_o = live_q[head_q] && age_q[head_q] == age_t'(Offset);
  assign last_o  = retire;
  assign tag_o   = tag_q[head_q];
  assign live_o  = live_q;
  assign age_o   = age_q;
  assign tags_o  = tag_q;

  // A new event never finds its entry still live
  always_comb begin
    if (rst_ni) begin
      assert (!in_first_i || !live_q[tail_q]);
    end
  end

  // Invariants for the induction
  // Live entries run from head to tail, each at least one slot younger than the one before.
  index_t newest;

  assign newest = tail_q - index_t'(1);

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < int'(Entries); i++) begin
        index_t index;
        index_t after;
        index = head_q + index_t'(i);
        after = index + index_t'(1);
        assert (live_q[index] == (i < $countones(live_q)));
        if (live_q[index]) begin
          assert (age_q[index] != '0 && age_q[index] <= age_t'(LastAge));
        end else begin
          assert (age_q[index] == '0);
        end
        if (live_q[index] && live_q[after] && after != head_q) begin
          assert (32'(age_q[index]) >= 32'(age_q[after]) + Slot);
        end
      end
      assert (tail_q == head_q + index_t'($countones(live_q)));
      assert ($countones(live_q) < Entries || live_q == '1);
      if (live_q[newest]) begin
        assert (32'(since_i) == ((32'(age_q[newest]) < Slot) ? 32'(age_q[newest]) : Slot));
      end else if (32'(since_i) < Slot) begin
        assert (32'(since_i) > LastAge);
      end
    end
  end

endmodule
