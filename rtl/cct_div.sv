// Pipelined restoring divider for unsigned operands with a bounded quotient.
module cct_div #(
    parameter int unsigned NumWidth = 26,
    parameter int unsigned DenWidth = 14,
    parameter int unsigned QuoWidth = 12,
    parameter int unsigned StepsPerStage = 1,
    parameter int unsigned StepBits = 1,  // quotient bits per step, 1 or 2
    parameter type payload_t = logic,
    localparam int unsigned QuoSteps = (QuoWidth + StepBits - 1) / StepBits,
    localparam int unsigned FirstStage = (StepBits > 1) ? 1 : 0,  // forms three times the divisor
    localparam int unsigned Latency = FirstStage + (QuoSteps + StepsPerStage - 1) / StepsPerStage
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic     [NumWidth-1:0] num_i,
    input  logic     [DenWidth-1:0] den_i,
    input  payload_t                payload_i,
    output logic                    valid_o,
    output logic     [QuoWidth-1:0] quo_o,
    output payload_t                payload_o
);

  localparam int unsigned HighWidth = (NumWidth > QuoWidth) ? NumWidth - QuoWidth : 1;
  // Pairs of bits take a zero quotient bit on top when the quotient width is odd.
  localparam int unsigned InnerWidth = QuoSteps * StepBits;
  localparam int unsigned MultipleWidth = DenWidth + 2;  // up to three times the divisor
  localparam int unsigned CheckWidth = NumWidth + DenWidth;

  // STAGE STATE
  logic     [     DenWidth-1:0] remainder_q  [Latency];
  logic     [   InnerWidth-1:0] shift_q      [Latency];
  logic     [     DenWidth-1:0] den_q        [Latency];
  logic     [MultipleWidth-1:0] triple_q     [Latency];
  payload_t                     payload_q    [Latency];
  logic     [      Latency-1:0] valid_q;

  logic     [     DenWidth-1:0] remainder_in;
  logic     [   InnerWidth-1:0] shift_in;
  logic     [    HighWidth-1:0] num_high;

  // INITIAL REMAINDER
  always_comb begin
    num_high = '0;
    if (NumWidth > QuoWidth) begin
      num_high = HighWidth'(num_i >> QuoWidth);
    end
    remainder_in = DenWidth'(num_high >> (InnerWidth - QuoWidth));
    shift_in     = InnerWidth'(num_i);
  end

  // ONE QUOTIENT BIT
  function automatic logic [DenWidth+InnerWidth-1:0] divide_step(
      logic [DenWidth-1:0] remainder, logic [InnerWidth-1:0] shift, logic [DenWidth-1:0] den);
    logic [DenWidth:0] trial;
    logic [InnerWidth-1:0] next_shift;
    logic [DenWidth-1:0] next_remainder;
    trial = {remainder, shift[InnerWidth-1]};
    next_shift = shift << 1;
    if (trial >= {1'b0, den}) begin
      next_remainder = DenWidth'(trial - {1'b0, den});
      next_shift[0]  = 1'b1;
    end else begin
      next_remainder = trial[DenWidth-1:0];
    end
    return {next_remainder, next_shift};
  endfunction

  // TWO QUOTIENT BITS
  // The three trial differences are formed side by side, and the highest one that does not
  // borrow is kept.
  function automatic logic [DenWidth+InnerWidth-1:0] divide_pair(
      logic [DenWidth-1:0] remainder, logic [InnerWidth-1:0] shift, logic [DenWidth-1:0] den,
      logic [MultipleWidth-1:0] triple);
    logic [MultipleWidth-1:0] trial;
    logic [  MultipleWidth:0] less_one;
    logic [  MultipleWidth:0] less_two;
    logic [  MultipleWidth:0] less_three;
    logic [   InnerWidth-1:0] next_shift;
    logic [     DenWidth-1:0] next_remainder;
    trial = {remainder, shift[InnerWidth-1-:2]};
    less_one = {1'b0, trial} - (MultipleWidth + 1)'(den);
    less_two = {1'b0, trial} - ((MultipleWidth + 1)'(den) << 1);
    less_three = {1'b0, trial} - {1'b0, triple};
    next_shift = shift << 2;
    if (!less_three[MultipleWidth]) begin
      next_remainder  = DenWidth'(less_three);
      next_shift[1:0] = 2'd3;
    end else if (!less_two[MultipleWidth]) begin
      next_remainder  = DenWidth'(less_two);
      next_shift[1:0] = 2'd2;
    end else if (!less_one[MultipleWidth]) begin
      next_remainder  = DenWidth'(less_one);
      next_shift[1:0] = 2'd1;
    end else begin
      next_remainder = DenWidth'(trial);
    end
    return {next_remainder, next_shift};
  endfunction

  // STAGES
  for (genvar stage = 0; stage < Latency; stage++) begin : g_stage
    localparam bit Prepare = FirstStage > 0 && stage == 0;
    localparam int unsigned FirstStep = Prepare ? 0 : (stage - FirstStage) * StepsPerStage;
    localparam int unsigned NumSteps = (FirstStep + StepsPerStage > QuoSteps) ?
        QuoSteps - FirstStep : StepsPerStage;

    logic     [     DenWidth-1:0] remainder_d;
    logic     [   InnerWidth-1:0] shift_d;
    logic     [     DenWidth-1:0] den_d;
    logic     [MultipleWidth-1:0] triple_d;
    payload_t                     payload_d;
    logic                         valid_d;

    if (stage == 0) begin : g_first
      assign remainder_d = remainder_in;
      assign shift_d     = shift_in;
      assign den_d       = den_i;
      assign triple_d    = MultipleWidth'(den_i) + (MultipleWidth'(den_i) << 1);
      assign payload_d   = payload_i;
      assign valid_d     = valid_i;
    end else begin : g_next
      assign remainder_d = remainder_q[stage-1];
      assign shift_d     = shift_q[stage-1];
      assign den_d       = den_q[stage-1];
      assign triple_d    = triple_q[stage-1];
      assign payload_d   = payload_q[stage-1];
      assign valid_d     = valid_q[stage-1];
    end

    if (Prepare) begin : g_prepare
      always_ff @(posedge clk_i) begin
        remainder_q[stage] <= remainder_d;
        shift_q[stage]     <= shift_d;
        den_q[stage]       <= den_d;
        triple_q[stage]    <= triple_d;
        payload_q[stage]   <= payload_d;
      end
    end else begin : g_steps
      always_ff @(posedge clk_i) begin
        logic [  DenWidth-1:0] remainder;
        logic [InnerWidth-1:0] shift;
        remainder = remainder_d;
        shift = shift_d;
        for (int step = 0; step < NumSteps; step++) begin
          if (StepBits > 1) begin
            {remainder, shift} = divide_pair(remainder, shift, den_d, triple_d);
          end else begin
            {remainder, shift} = divide_step(remainder, shift, den_d);
          end
        end
        remainder_q[stage] <= remainder;
        shift_q[stage]     <= shift;
        den_q[stage]       <= den_d;
        triple_q[stage]    <= triple_d;
        payload_q[stage]   <= payload_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_d;
      end
    end
  end

  assign valid_o   = valid_q[Latency-1];
  assign quo_o     = QuoWidth'(shift_q[Latency-1]);
  assign payload_o = payload_q[Latency-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (NumWidth <= DenWidth + QuoWidth && StepsPerStage > 0 && StepBits inside {1, 2})
    else $fatal(1, "divider widths out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> CheckWidth'(num_high) < CheckWidth'(den_i))
  else $error("quotient does not fit");
`endif

endmodule
