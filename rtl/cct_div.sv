// Pipelined restoring divider for unsigned operands with a bounded quotient.
module cct_div #(
    parameter int unsigned NumWidth = 26,
    parameter int unsigned DenWidth = 14,
    parameter int unsigned QuoWidth = 12,
    parameter int unsigned StepsPerStage = 1,
    parameter type payload_t = logic,
    localparam int unsigned Latency = (QuoWidth + StepsPerStage - 1) / StepsPerStage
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

  // STAGE STATE
  logic     [ DenWidth-1:0] remainder_q  [Latency];
  logic     [ QuoWidth-1:0] shift_q      [Latency];
  logic     [ DenWidth-1:0] den_q        [Latency];
  payload_t                 payload_q    [Latency];
  logic     [  Latency-1:0] valid_q;

  logic     [ DenWidth-1:0] remainder_in;
  logic     [ QuoWidth-1:0] shift_in;
  logic     [HighWidth-1:0] num_high;

  // INITIAL REMAINDER
  always_comb begin
    num_high = '0;
    if (NumWidth > QuoWidth) begin
      num_high = HighWidth'(num_i >> QuoWidth);
    end
    remainder_in = DenWidth'(num_high);
    shift_in     = QuoWidth'(num_i);
  end

  // ONE QUOTIENT BIT
  function automatic logic [DenWidth+QuoWidth-1:0] divide_step(
      logic [DenWidth-1:0] remainder, logic [QuoWidth-1:0] shift, logic [DenWidth-1:0] den);
    logic [  DenWidth:0] trial;
    logic [QuoWidth-1:0] next_shift;
    logic [DenWidth-1:0] next_remainder;
    trial = {remainder, shift[QuoWidth-1]};
    next_shift = shift << 1;
    if (trial >= {1'b0, den}) begin
      next_remainder = DenWidth'(trial - {1'b0, den});
      next_shift[0]  = 1'b1;
    end else begin
      next_remainder = trial[DenWidth-1:0];
    end
    return {next_remainder, next_shift};
  endfunction

  // STAGES
  for (genvar stage = 0; stage < Latency; stage++) begin : g_stage
    localparam int unsigned FirstStep = stage * StepsPerStage;
    localparam int unsigned NumSteps = (FirstStep + StepsPerStage > QuoWidth) ?
        QuoWidth - FirstStep : StepsPerStage;

    logic     [DenWidth-1:0] remainder_d;
    logic     [QuoWidth-1:0] shift_d;
    logic     [DenWidth-1:0] den_d;
    payload_t                payload_d;
    logic                    valid_d;

    if (stage == 0) begin : g_first
      assign remainder_d = remainder_in;
      assign shift_d     = shift_in;
      assign den_d       = den_i;
      assign payload_d   = payload_i;
      assign valid_d     = valid_i;
    end else begin : g_next
      assign remainder_d = remainder_q[stage-1];
      assign shift_d     = shift_q[stage-1];
      assign den_d       = den_q[stage-1];
      assign payload_d   = payload_q[stage-1];
      assign valid_d     = valid_q[stage-1];
    end

    always_ff @(posedge clk_i) begin
      logic [DenWidth-1:0] remainder;
      logic [QuoWidth-1:0] shift;
      remainder = remainder_d;
      shift = shift_d;
      for (int step = 0; step < NumSteps; step++) begin
        {remainder, shift} = divide_step(remainder, shift, den_d);
      end
      remainder_q[stage] <= remainder;
      shift_q[stage]     <= shift;
      den_q[stage]       <= den_d;
      payload_q[stage]   <= payload_d;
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
  assign quo_o     = shift_q[Latency-1];
  assign payload_o = payload_q[Latency-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (NumWidth <= DenWidth + QuoWidth && StepsPerStage > 0)
    else $fatal(1, "divider widths out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> remainder_in < den_i)
  else $error("quotient does not fit");
`endif

endmodule
