// Split of every labelled tower between its two leading seeds of the same final label.
module cct_split
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned ShareLatency = 15,  // input row to its shares, checked here
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      logic parity;
      struct packed {
        cct_label_t     label;
        cct_own_label_t own;
        cct_tower_t     tower;
      } [Cfg.num_eta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      logic parity;
      struct packed {
        cct_label_t     label;
        cct_own_label_t own;
        cct_tower_t     tower;
        struct packed {
          logic                           valid;
          logic [4:0]                     position;
          et_t                            part;
          logic [CentroidWeightWidth-1:0] weight;
        } [1:0] share;
      } [Cfg.num_eta-1:0] tower;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    input in_row_t in_row_i,

    output logic     out_valid_o,
    output out_row_t out_row_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam out_row_t OutProbe = '0;
  localparam int unsigned PositionWidth = $bits(OutProbe.tower[0].share[0].position);
  localparam int unsigned Reach = 2;
  localparam int unsigned Span = 2 * Reach + 1;
  localparam int unsigned BlockRows = 3;  // blocks of 2x2 towers or less over the window
  localparam int unsigned NumBlocks = BlockRows * BlockRows;
  localparam int unsigned NumPairs = (NumBlocks + 1) / 2;
  localparam int unsigned FirstShareIndex = Reach;
  localparam int unsigned LastShareIndex = ReadoutRows - 1 - Reach;

  localparam int unsigned WeightWidth = $bits(OutProbe.tower[0].share[0].weight);
  localparam int unsigned WeightFrac = WeightWidth - EtWidth;

  // The second weight never exceeds half of the tower. The divider takes two pairs of quotient
  // bits per stage after a first stage that triples the seed sum.
  localparam int unsigned QuoWidth = WeightWidth - 1;
  localparam int unsigned DivSteps = 2;
  localparam int unsigned DivStepBits = 2;
  localparam int unsigned DivPairs = (QuoWidth + DivStepBits - 1) / DivStepBits;
  localparam int unsigned DivLatency = 1 + (DivPairs + DivSteps - 1) / DivSteps;
  localparam int unsigned ProductWidth = 2 * EtWidth;
  localparam int unsigned NumWidth = ProductWidth + WeightFrac;
  localparam int unsigned DenWidth = EtWidth + 1;

  // Window rows, four stages to the divider, the divider and the share stage
  localparam int unsigned PipeLatency = Reach + 4 + DivLatency + 1;

  if (PipeLatency != ShareLatency) begin : g_schedule_error
    $fatal(1, "shares %0d cycles after their input row, schedule %0d", PipeLatency, ShareLatency);
  end

  // TYPES
  typedef struct packed {
    logic      valid;
    et_t       et;
    label_id_t id;     // own label
  } key_t;

  typedef struct packed {
    key_t                     key;
    logic [PositionWidth-1:0] position;
  } candidate_t;

  typedef struct packed {
    candidate_t first;
    candidate_t second;
  } ranked_t;

  typedef struct packed {
    logic                     first;
    logic                     last;
    phi_t                     phi;
    logic [RowIndexWidth-1:0] index;
    logic                     parity;
  } meta_t;

  typedef struct packed {
    cct_label_t     label;
    cct_own_label_t own;
    cct_tower_t     tower;
  } center_t;

  typedef struct packed {
    center_t                  center;
    logic                     first_valid;
    logic [PositionWidth-1:0] first_position;
    logic                     second_valid;
    logic [PositionWidth-1:0] second_position;
  } carry_t;

  // RANKING
  // Higher seed ET, lower label
  function automatic logic beats(key_t a, key_t b);
    return a.valid && (!b.valid || a.et > b.et || (a.et == b.et && a.id < b.id));
  endfunction

  function automatic ranked_t merge(ranked_t a, ranked_t b);
    ranked_t result;
    if (beats(a.first.key, b.first.key)) begin
      result.first  = a.first;
      result.second = beats(a.second.key, b.first.key) ? a.second : b.first;
    end else begin
      result.first  = b.first;
      result.second = beats(a.first.key, b.second.key) ? a.first : b.second;
    end
    return result;
  endfunction

  // WINDOW
  // Rows c-2 to c+2
  in_row_t            window_q       [Span-1];
  in_row_t            window         [  Span];
  logic    [Span-2:0] window_valid_q;
  logic               valid1_q;
  logic               valid2_q;
  logic               valid3_q;
  logic               valid4_q;

  always_comb begin
    for (int row = 0; row < Span - 1; row++) begin
      window[row] = window_q[row];
    end
    window[Span-1] = in_row_i;
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < Span - 1; row++) begin
      window_q[row] <= window[row+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
    end else begin
      window_valid_q <= {in_valid_i, window_valid_q[Span-2:1]};
    end
  end

  // CANDIDATES AND FIRST MERGE
  meta_t                              meta1_q;
  logic                               share_ok1_q;
  center_t [NumEta-1:0]               center1_q;
  ranked_t [NumEta-1:0][NumPairs-1:0] pairs1_q;

  always_ff @(posedge clk_i) begin
    in_row_t center_row;
    center_row = window[Reach];

    meta1_q.first <= center_row.first;
    meta1_q.last <= center_row.last;
    meta1_q.phi <= center_row.phi;
    meta1_q.index <= center_row.index;
    meta1_q.parity <= center_row.parity;

    // 5x5 window inside the readout
    share_ok1_q <= center_row.index >= RowIndexWidth'(FirstShareIndex) &&
        center_row.index <= RowIndexWidth'(LastShareIndex);

    for (int eta = 0; eta < NumEta; eta++) begin
      candidate_t [NumBlocks-1:0] block;
      ranked_t [NumBlocks-1:0] single;
      cct_label_t label;

      label = center_row.tower[eta].label;
      center1_q[eta].label <= label;
      center1_q[eta].own   <= center_row.tower[eta].own;
      center1_q[eta].tower <= center_row.tower[eta].tower;

      // Seeds are never adjacent, so a block holds at most one of them.
      block = '0;
      for (int row = 0; row < Span; row++) begin
        for (int column = 0; column < Span; column++) begin
          if (eta + column >= Reach && eta + column < NumEta + Reach) begin
            logic match;
            candidate_t candidate;
            match = window[row].tower[eta+column-Reach].own.valid &&
                window[row].tower[eta+column-Reach].label.valid && label.valid &&
                window[row].tower[eta+column-Reach].label.id == label.id;
            candidate.key.valid = 1'b1;
            candidate.key.et = window[row].tower[eta+column-Reach].tower.et;
            candidate.key.id = window[row].tower[eta+column-Reach].own.id;
            candidate.position = PositionWidth'(row * Span + column);
            block[(row/2)*BlockRows+column/2] |= match ? candidate : '0;
          end
        end
      end

      for (int index = 0; index < NumBlocks; index++) begin
        single[index].first  = block[index];
        single[index].second = '0;
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (2 * pair + 1 < NumBlocks) begin
          pairs1_q[eta][pair] <= merge(single[2*pair], single[2*pair+1]);
        end else begin
          pairs1_q[eta][pair] <= single[2*pair];
        end
      end
    end
  end

  // SECOND AND THIRD MERGE
  meta_t                     meta2_q;
  logic                      share_ok2_q;
  center_t [NumEta-1:0]      center2_q;
  ranked_t [NumEta-1:0][1:0] pairs2_q;

  always_ff @(posedge clk_i) begin
    meta2_q <= meta1_q;
    share_ok2_q <= share_ok1_q;
    center2_q <= center1_q;
    for (int eta = 0; eta < NumEta; eta++) begin
      pairs2_q[eta][0] <= merge(
          merge(pairs1_q[eta][0], pairs1_q[eta][1]), merge(pairs1_q[eta][2], pairs1_q[eta][3])
      );
      pairs2_q[eta][1] <= pairs1_q[eta][4];
    end
  end

  // LEADING PAIR
  meta_t                              meta3_q;
  logic                               share_ok3_q;
  center_t [NumEta-1:0]               center3_q;
  ranked_t [NumEta-1:0]               top3_q;
  logic    [NumEta-1:0][DenWidth-1:0] sum3_q;

  always_ff @(posedge clk_i) begin
    meta3_q <= meta2_q;
    share_ok3_q <= share_ok2_q;
    center3_q <= center2_q;
    for (int eta = 0; eta < NumEta; eta++) begin
      ranked_t top;
      top = merge(pairs2_q[eta][0], pairs2_q[eta][1]);
      top3_q[eta] <= top;
      sum3_q[eta] <= DenWidth'(top.first.key.et) + DenWidth'(top.second.key.et);
    end
  end

  // DIVIDER OPERANDS
  meta_t                             meta4_q;
  carry_t [NumEta-1:0]               carry4_q;
  logic   [NumEta-1:0][NumWidth-1:0] num4_q;
  logic   [NumEta-1:0][DenWidth-1:0] den4_q;

  always_ff @(posedge clk_i) begin
    meta4_q <= meta3_q;
    for (int eta = 0; eta < NumEta; eta++) begin
      logic first_valid;
      logic shared;
      first_valid = share_ok3_q && top3_q[eta].first.key.valid;
      shared = first_valid && top3_q[eta].second.key.valid && sum3_q[eta] != '0;

      carry4_q[eta].center <= center3_q[eta];
      carry4_q[eta].first_valid <= first_valid;
      carry4_q[eta].first_position <= top3_q[eta].first.position;
      carry4_q[eta].second_valid <= shared;
      carry4_q[eta].second_position <= top3_q[eta].second.position;

      // Towers that are not shared divide zero by one.
      num4_q[eta] <= shared ?
          NumWidth'(center3_q[eta].tower.et * top3_q[eta].second.key.et) << WeightFrac : '0;
      den4_q[eta] <= shared ? sum3_q[eta] : DenWidth'(1);
    end
  end

  // DIVIDERS
  logic   [NumEta-1:0]               div_valid;
  logic   [NumEta-1:0][QuoWidth-1:0] quotient;
  carry_t [NumEta-1:0]               carry5;
  meta_t                             meta_pipe_q[DivLatency];

  for (genvar eta = 0; eta < NumEta; eta++) begin : g_div
    cct_div #(
        .NumWidth     (NumWidth),
        .DenWidth     (DenWidth),
        .QuoWidth     (QuoWidth),
        .StepsPerStage(DivSteps),
        .StepBits     (DivStepBits),
        .payload_t    (carry_t)
    ) u_div (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid4_q),
        .num_i    (num4_q[eta]),
        .den_i    (den4_q[eta]),
        .payload_i(carry4_q[eta]),
        .valid_o  (div_valid[eta]),
        .quo_o    (quotient[eta]),
        .payload_o(carry5[eta])
    );
  end

  always_ff @(posedge clk_i) begin
    meta_pipe_q[0] <= meta4_q;
    for (int stage = 1; stage < DivLatency; stage++) begin
      meta_pipe_q[stage] <= meta_pipe_q[stage-1];
    end
  end

  // SHARES
  meta_t meta5;
  assign meta5 = meta_pipe_q[DivLatency-1];

  always_ff @(posedge clk_i) begin
    out_row_o        <= '0;
    out_row_o.first  <= meta5.first;
    out_row_o.last   <= meta5.last;
    out_row_o.phi    <= meta5.phi;
    out_row_o.index  <= meta5.index;
    out_row_o.parity <= meta5.parity;
    for (int eta = 0; eta < NumEta; eta++) begin
      carry_t carry;
      logic [WeightWidth-1:0] whole;
      logic [WeightWidth-1:0] second_weight;
      et_t second_part;
      carry = carry5[eta];
      whole = WeightWidth'(carry.center.tower.et) << WeightFrac;
      second_weight = carry.second_valid ? WeightWidth'(quotient[eta]) : '0;
      second_part = et_t'(second_weight >> WeightFrac);

      out_row_o.tower[eta].label <= carry.center.label;
      out_row_o.tower[eta].own <= carry.center.own;
      out_row_o.tower[eta].tower <= carry.center.tower;
      out_row_o.tower[eta].share[0].valid <= carry.first_valid;
      out_row_o.tower[eta].share[0].position <= carry.first_position;
      out_row_o.tower[eta].share[0].part <= carry.center.tower.et - second_part;
      out_row_o.tower[eta].share[0].weight <= whole - second_weight;
      out_row_o.tower[eta].share[1].valid <= carry.second_valid;
      out_row_o.tower[eta].share[1].position <= carry.second_position;
      out_row_o.tower[eta].share[1].part <= second_part;
      out_row_o.tower[eta].share[1].weight <= second_weight;
    end
  end

  // VALID CHAIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q    <= 1'b0;
      valid2_q    <= 1'b0;
      valid3_q    <= 1'b0;
      valid4_q    <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid1_q    <= window_valid_q[Reach];
      valid2_q    <= valid1_q;
      valid3_q    <= valid2_q;
      valid4_q    <= valid3_q;
      out_valid_o <= div_valid[0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // No adjacent seeds
  logic [NumEta-1:0] seed_mask;
  logic [NumEta-1:0] previous_mask_q;
  logic              previous_valid_q;

  always_comb begin
    for (int eta = 0; eta < NumEta; eta++) begin
      seed_mask[eta] = in_row_i.tower[eta].own.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
    end else begin
      previous_valid_q <= in_valid_i && !in_row_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    previous_mask_q <= seed_mask;
  end

  function automatic logic seeds_touch(logic [NumEta-1:0] row, logic [NumEta-1:0] above);
    logic [NumEta-1:0] spread;
    spread = above | (above << 1) | (above >> 1);
    return |(row & (row << 1)) || |(row & spread);
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !seeds_touch(
      seed_mask, previous_valid_q ? previous_mask_q : '0
  ))
  else $error("adjacent seeds in the readout");

  // Dividers in step
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_valid == '0 || div_valid == '1)
  else $error("column dividers out of step");
`endif

endmodule
