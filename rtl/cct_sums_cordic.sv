// Pipelined vectoring CORDIC giving the missing ET magnitude and angle of (X, Y).
module cct_sums_cordic
  import cct_pkg::*;
#(
    parameter int unsigned InWidth = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      in_valid_i,
    input logic signed [InWidth-1:0] in_x_i,
    input logic signed [InWidth-1:0] in_y_i,
    input seq_t                      in_seq_i,

    output logic                     out_valid_o,
    output logic [     MetWidth-1:0] out_met_o,
    output logic [MetAngleWidth-1:0] out_angle_o,
    output seq_t                     out_seq_o
);

  // CONSTANTS
  localparam int unsigned Iterations = 12;
  localparam int unsigned CountFracBits = 16;  // CORDIC units of 1/65536 count
  localparam int unsigned ScaleShift = TrigFracBits - CountFracBits;
  localparam int unsigned Width = InWidth - ScaleShift + 2;  // gain of the fold and the iterations
  localparam int unsigned AngleWidth = 16;  // 1/65536 turn
  localparam int unsigned GainBits = 20;
  localparam int unsigned Gain = 636751;  // round(2^20 / K) for twelve iterations
  localparam int unsigned GainSplit = 10;
  localparam int unsigned DropBits = CountFracBits - 8;  // magnitude kept to 1/256 count
  localparam int unsigned MagShift = GainBits + CountFracBits - DropBits;
  localparam int unsigned MagWidth = 25;  // a larger truncated magnitude is above 65535 counts
  localparam int unsigned PartWidth = MagWidth + GainSplit;
  localparam int unsigned ProductWidth = MagWidth + GainBits;
  localparam logic [AngleWidth-1:0] Quarter = AngleWidth'(1 << (AngleWidth - 2));
  localparam logic [AngleWidth-1:0] Half = AngleWidth'(1 << (AngleWidth - 1));
  localparam logic [AngleWidth-1:0] AngleRound = AngleWidth'(1 << (AngleWidth - MetAngleWidth - 1));

  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic signed [Width-1:0] coord_t;

  localparam angle_t Arctan[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5
  };

  typedef struct packed {
    logic neg_x;
    logic neg_y;
    logic zero;
    seq_t seq;
  } vector_flags_t;

  // ABSOLUTE VALUES
  coord_t        in_x;
  coord_t        in_y;
  logic          abs_valid_q;
  coord_t        abs_x_q;
  coord_t        abs_y_q;
  vector_flags_t abs_flags_q;

  // The scale drops to 1/65536 count on entry, which keeps the iteration adders short enough for
  // one cycle each.
  assign in_x = coord_t'(in_x_i >>> ScaleShift);
  assign in_y = coord_t'(in_y_i >>> ScaleShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q <= 1'b0;
    end else begin
      abs_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    abs_x_q <= in_x[Width-1] ? -in_x : in_x;
    abs_y_q <= in_y[Width-1] ? -in_y : in_y;
    abs_flags_q <= '{
        neg_x: in_x[Width-1],
        neg_y: in_y[Width-1],
        zero: in_x == '0 && in_y == '0,
        seq: in_seq_i
    };
  end

  // OCTANT FOLD
  logic          fold_valid_q;
  coord_t        fold_x_q;
  coord_t        fold_y_q;
  logic          fold_swap_q;
  vector_flags_t fold_flags_q;
  logic          swap;

  assign swap = abs_y_q > abs_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= abs_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fold_x_q     <= swap ? abs_y_q : abs_x_q;
    fold_y_q     <= swap ? abs_x_q : abs_y_q;
    fold_swap_q  <= swap;
    fold_flags_q <= abs_flags_q;
  end

  // ITERATIONS
  logic          [Iterations:0] iter_valid;
  coord_t                       iter_x     [Iterations+1];
  coord_t                       iter_y     [Iterations+1];
  angle_t                       iter_z     [Iterations+1];
  logic          [Iterations:0] iter_swap;
  vector_flags_t                iter_flags [Iterations+1];

  assign iter_valid[0] = fold_valid_q;
  assign iter_x[0]     = fold_x_q;
  assign iter_y[0]     = fold_y_q;
  assign iter_z[0]     = '0;
  assign iter_swap[0]  = fold_swap_q;
  assign iter_flags[0] = fold_flags_q;

  for (genvar i = 0; i < Iterations; i++) begin : g_iter
    logic    valid_q;
    coord_t  x_q;
    coord_t  y_q;
    angle_t  z_q;
    logic    swap_q;
    vector_flags_t flags_q;
    logic    down;

    assign down = !iter_y[i][Width-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= iter_valid[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (down) begin
        x_q <= iter_x[i] + (iter_y[i] >>> i);
        y_q <= iter_y[i] - (iter_x[i] >>> i);
        z_q <= iter_z[i] + Arctan[i];
      end else begin
        x_q <= iter_x[i] - (iter_y[i] >>> i);
        y_q <= iter_y[i] + (iter_x[i] >>> i);
        z_q <= iter_z[i] - Arctan[i];
      end
      swap_q  <= iter_swap[i];
      flags_q <= iter_flags[i];
    end

    assign iter_valid[i+1] = valid_q;
    assign iter_x[i+1]     = x_q;
    assign iter_y[i+1]     = y_q;
    assign iter_z[i+1]     = z_q;
    assign iter_swap[i+1]  = swap_q;
    assign iter_flags[i+1] = flags_q;
  end

  // GAIN PRODUCTS AND ANGLE UNFOLD
  // The three unfold steps reduce to one add modulo a turn: a base set by the octant flags plus
  // or minus the CORDIC angle, with the output rounding folded into the base.
  /* verilator lint_off UNUSEDSIGNAL */  // the magnitude keeps 1/256 count, the angle 1/1024 turn
  coord_t                            last_x;
  angle_t                            angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t                            last_z;
  logic                              last_swap;
  vector_flags_t                     last_flags;
  logic                              mag_over;
  logic          [     MagWidth-1:0] mag_trunc;
  angle_t                            unfold_base;
  logic                              unfold_neg;
  logic                              gain_valid_q;
  logic                              gain_over_q;
  logic          [    PartWidth-1:0] gain_high_q;
  logic          [    PartWidth-1:0] gain_low_q;
  logic          [MetAngleWidth-1:0] angle_q;
  logic                              gain_zero_q;
  seq_t                              gain_seq_q;

  assign last_x     = iter_x[Iterations];
  assign last_z     = iter_z[Iterations];
  assign last_swap  = iter_swap[Iterations];
  assign last_flags = iter_flags[Iterations];
  assign mag_over   = |last_x[Width-1:MagWidth+DropBits];
  assign mag_trunc  = last_x[MagWidth+DropBits-1:DropBits];

  always_comb begin
    angle_t base;
    base = last_swap ? Quarter : '0;
    base = last_flags.neg_x ? Half - base : base;
    base = last_flags.neg_y ? -base : base;
    unfold_base = base + AngleRound;
    unfold_neg = last_swap ^ last_flags.neg_x ^ last_flags.neg_y;
    angle_sum = unfold_neg ? unfold_base - last_z : unfold_base + last_z;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
    end else begin
      gain_valid_q <= iter_valid[Iterations];
    end
  end

  always_ff @(posedge clk_i) begin
    gain_over_q <= mag_over;
    gain_high_q <= PartWidth'(mag_trunc) * PartWidth'(Gain >> GainSplit);
    gain_low_q  <= PartWidth'(mag_trunc) * PartWidth'(Gain % (1 << GainSplit));
    angle_q     <= angle_sum[AngleWidth-1-:MetAngleWidth];
    gain_zero_q <= last_flags.zero;
    gain_seq_q  <= last_flags.seq;
  end

  // MAGNITUDE
  logic [ ProductWidth-1:0] product;
  logic [ ProductWidth-1:0] rounded;
  logic                     out_valid_q;
  logic [     MetWidth-1:0] out_met_q;
  logic [MetAngleWidth-1:0] out_angle_q;
  seq_t                     out_seq_q;

  assign product = (ProductWidth'(gain_high_q) << GainSplit) + ProductWidth'(gain_low_q);
  assign rounded = (product + ProductWidth'(1 << (MagShift - 1))) >> MagShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= gain_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_zero_q) begin
      out_met_q   <= '0;
      out_angle_q <= '0;
    end else begin
      out_met_q <= (gain_over_q || |rounded[ProductWidth-1:MetWidth]) ? '1 : rounded[MetWidth-1:0];
      out_angle_q <= angle_q;
    end
    out_seq_q <= gain_seq_q;
  end

  assign out_valid_o = out_valid_q;
  assign out_met_o   = out_met_q;
  assign out_angle_o = out_angle_q;
  assign out_seq_o   = out_seq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (TrigFracBits >= CountFracBits && MagShift > MetWidth && DropBits + MagWidth < Width)
    else $fatal(1, "CORDIC widths out of range");

  // x stays positive
  for (genvar i = 0; i <= Iterations; i++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iter_valid[i] && !iter_flags[i].zero |-> !iter_x[i][Width-1] && iter_x[i] != '0)
    else $error("CORDIC x not positive at iteration %0d", i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid_q |-> !fold_y_q[Width-1] && fold_y_q <= fold_x_q)
  else $error("octant fold left y outside 0 to x");
`endif

endmodule
