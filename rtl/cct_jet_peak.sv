// Separable 9x9 local-maximum test of the peak keys with the seed tie rule.
module cct_jet_peak
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             in_valid_i,
    input logic         [RowIndexWidth-1:0] in_index_i,  // replay index of the centre
    input cct_jet_key_t [       NumEta-1:0] in_key_i,
    input logic         [       NumEta-1:0] in_sat_i,

    output logic                               start_o,      // the first centre loads now
    output logic                               out_valid_o,
    output logic                               out_first_o,
    output logic                               out_last_o,
    output phi_t                               out_phi_o,
    output logic [NumEta-1:0][JetSumWidth-1:0] out_sum_o,
    output logic [NumEta-1:0]                  out_sat_o,
    output logic [NumEta-1:0]                  out_peak_o
);

  // SIZES
  // Window sums reach the test for replay indices 4 to 83. Centres are indices 8 to 79.
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned FirstCentre = HaloRows;
  localparam int unsigned LastCentre = HaloRows + NumPhi - 1;
  localparam int unsigned QuadCount = NumEta + JetHalf - 1;  // eta -4 to NumEta-2, start of four
  localparam int unsigned DelayRows = JetHalf;

  localparam int unsigned KeyWidth = $bits(cct_jet_key_t);

  typedef logic [KeyWidth-1:0] key_t;
  typedef key_t [NumEta-1:0] keys_t;

  typedef struct packed {
    keys_t             key;
    logic [NumEta-1:0] sat;
    logic [NumEta-1:0] partial;  // beats the row and the four rows above
  } held_row_t;

  function automatic key_t max2(key_t a, key_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic key_t key_at(keys_t keys, int eta);
    if (eta >= 0 && eta < int'(NumEta)) begin
      return keys[eta];
    end
    return '0;
  endfunction

  // Positions beyond the eta edges read as zero. A centre whose window sum is zero can never
  // pass the jet threshold, so the zeros need no valid bits.
  function automatic key_t quad_at(key_t [QuadCount-1:0] quads, int eta);
    if (eta >= -int'(JetHalf) + 1 && eta < int'(NumEta)) begin
      return quads[eta+int'(JetHalf)-1];
    end
    return '0;
  endfunction

  // ROW MAXIMA OF FOUR
  logic                      quad_valid_q;
  logic  [RowIndexWidth-1:0] quad_index_q;
  key_t  [    QuadCount-1:0] quad_q;
  keys_t                     quad_key_q;
  logic  [       NumEta-1:0] quad_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= 1'b0;
    end else begin
      quad_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      quad_index_q <= in_index_i;
      quad_key_q   <= in_key_i;
      quad_sat_q   <= in_sat_i;
      for (int slot = 0; slot < int'(QuadCount); slot++) begin
        int eta;
        eta = slot - int'(JetHalf) + 1;
        quad_q[slot] <= max2(
            max2(
                key_at(in_key_i, eta), key_at(in_key_i, eta + 1)
            ),
            max2(
                key_at(in_key_i, eta + 2), key_at(in_key_i, eta + 3))
        );
      end
    end
  end

  // ROW MAXIMA OF NINE
  // Left of the centre must be strictly lower, right of it lower or equal.
  logic                      nine_valid_q;
  logic  [RowIndexWidth-1:0] nine_index_q;
  keys_t                     nine_q;
  keys_t                     nine_key_q;
  logic  [       NumEta-1:0] nine_sat_q;
  logic  [       NumEta-1:0] nine_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nine_valid_q <= 1'b0;
    end else begin
      nine_valid_q <= quad_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_valid_q) begin
      nine_index_q <= quad_index_q;
      nine_key_q   <= quad_key_q;
      nine_sat_q   <= quad_sat_q;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        key_t left;
        key_t right;
        left  = quad_at(quad_q, eta - int'(JetHalf));
        right = quad_at(quad_q, eta + 1);
        nine_q[eta] <= max2(max2(left, right), quad_key_q[eta]);
        nine_row_q[eta] <= left < quad_key_q[eta] && right <= quad_key_q[eta];
      end
    end
  end

  // PAIRS OF ROWS
  logic                      pair_valid_q;
  logic  [RowIndexWidth-1:0] pair_index_q;
  keys_t                     pair_q;
  keys_t                     pair_key_q;
  logic  [       NumEta-1:0] pair_sat_q;
  logic  [       NumEta-1:0] pair_row_q;
  keys_t                     nine_previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= nine_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nine_valid_q) begin
      nine_previous_q <= nine_q;
      pair_index_q    <= nine_index_q;
      pair_key_q      <= nine_key_q;
      pair_sat_q      <= nine_sat_q;
      pair_row_q      <= nine_row_q;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        pair_q[eta] <= max2(nine_q[eta], nine_previous_q[eta]);
      end
    end
  end

  // FOUR-ROW MAXIMA
  // The register of the four-row maximum still holds the previous row's value, which is the
  // maximum of the four rows above this one.
  logic                          four_valid_q;
  logic      [RowIndexWidth-1:0] four_index_q;
  keys_t                         four_q;
  held_row_t                     four_row_q;
  keys_t     [              1:0] pair_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      four_valid_q <= 1'b0;
    end else begin
      four_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      pair_history_q <= {pair_history_q[0], pair_q};
      four_index_q   <= pair_index_q;
      four_row_q.key <= pair_key_q;
      four_row_q.sat <= pair_sat_q;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        four_q[eta] <= max2(pair_q[eta], pair_history_q[1][eta]);
        four_row_q.partial[eta] <= pair_row_q[eta] && four_q[eta] < pair_key_q[eta];
      end
    end
  end

  // TEST AGAINST THE ROWS BELOW
  // A centre is decided four rows after it, when the maximum of the four rows below arrives.
  held_row_t [    DelayRows-1:0]                  delay_q;
  held_row_t                                      centre;
  logic                                           centre_load;
  logic                                           out_valid_q;
  logic                                           out_first_q;
  logic                                           out_last_q;
  phi_t                                           out_phi_q;
  logic      [       NumEta-1:0][JetSumWidth-1:0] out_sum_q;
  logic      [       NumEta-1:0]                  out_sat_q;
  logic      [       NumEta-1:0]                  out_peak_q;
  logic      [RowIndexWidth-1:0]                  centre_index;

  assign centre = delay_q[DelayRows-1];
  assign centre_index = four_index_q - RowIndexWidth'(DelayRows);
  assign centre_load  = four_valid_q && 32'(four_index_q) >= FirstCentre + DelayRows &&
      32'(four_index_q) <= LastCentre + DelayRows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= centre_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (four_valid_q) begin
      delay_q <= {delay_q[DelayRows-2:0], four_row_q};
    end
    if (centre_load) begin
      out_first_q <= 32'(centre_index) == FirstCentre;
      out_last_q  <= 32'(centre_index) == LastCentre;
      out_phi_q   <= phi_t'(centre_index - RowIndexWidth'(HaloRows));
      out_sat_q   <= centre.sat;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        out_sum_q[eta]  <= centre.key[eta][KeyWidth-1-:JetSumWidth];  // window sum
        out_peak_q[eta] <= centre.partial[eta] && four_q[eta] <= centre.key[eta];
      end
    end
  end

  assign start_o     = centre_load && 32'(centre_index) == FirstCentre;
  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;
  assign out_phi_o   = out_phi_q;
  assign out_sum_o   = out_sum_q;
  assign out_sat_o   = out_sat_q;
  assign out_peak_o  = out_peak_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && 32'(in_index_i) != ReplayRows - 1 - JetHalf |=>
      in_valid_i && in_index_i == $past(
      in_index_i
  ) + 1'b1)
  else $error("window rows not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_last_o |=> out_valid_o && out_phi_o == $past(
      out_phi_o
  ) + 1'b1)
  else $error("centre rows not consecutive");
`endif

endmodule
