// Area subtraction, jet candidates and the running top twelve, one centre row per cycle.
module cct_jet_select
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 40,
    localparam int unsigned AreaWidth = JetSumWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               in_valid_i,
    input logic                               in_first_i,
    input logic                               in_last_i,
    input phi_t                               in_phi_i,
    input logic [NumEta-1:0][JetSumWidth-1:0] in_sum_i,
    input logic [NumEta-1:0]                  in_sat_i,
    input logic [NumEta-1:0]                  in_peak_i,

    // Event context
    input logic [    NumEta-1:0][AreaWidth-1:0] area_i,
    input logic [ObjEtWidth-1:0]                threshold_i,

    output logic                                busy_o,
    output logic                                list_valid_o,
    output logic [NumJets-1:0]                  list_valid_bits_o,
    output logic [NumJets-1:0][JetSumWidth-1:0] list_energy_o,
    output phi_t [NumJets-1:0]                  list_phi_o,
    output eta_t [NumJets-1:0]                  list_eta_o,
    output logic [NumJets-1:0]                  list_sat_o
);

  // SIZES
  // Two local maxima of one row are at least five towers apart, so each block of five
  // consecutive towers holds at most one candidate.
  localparam int unsigned BlockWidth = JetHalf + 1;
  localparam int unsigned NumBlocks = (NumEta + BlockWidth - 1) / BlockWidth;

  typedef logic [JetSumWidth-1:0] energy_t;

  typedef struct packed {
    logic    valid;
    logic    sat;
    eta_t    eta;
    energy_t energy;
  } candidate_t;

  typedef struct packed {
    logic    valid;
    logic    sat;
    phi_t    phi;
    eta_t    eta;
    energy_t energy;
  } jet_item_t;

  // JET ENERGY
  logic                 energy_valid_q;
  logic                 energy_first_q;
  logic                 energy_last_q;
  phi_t                 energy_phi_q;
  energy_t [NumEta-1:0] energy_q;
  logic    [NumEta-1:0] energy_sat_q;
  logic    [NumEta-1:0] energy_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_valid_q <= 1'b0;
    end else begin
      energy_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      energy_first_q <= in_first_i;
      energy_last_q  <= in_last_i;
      energy_phi_q   <= in_phi_i;
      energy_sat_q   <= in_sat_i;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        energy_t energy;
        energy = (in_sum_i[eta] > area_i[eta]) ? in_sum_i[eta] - area_i[eta] : '0;
        energy_q[eta] <= energy;
        energy_cand_q[eta] <= in_peak_i[eta] && energy > JetSumWidth'(threshold_i);
      end
    end
  end

  // BLOCKS OF FIVE
  logic                       block_valid_q;
  logic                       block_first_q;
  logic                       block_last_q;
  phi_t                       block_phi_q;
  candidate_t [NumBlocks-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= energy_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (energy_valid_q) begin
      block_first_q <= energy_first_q;
      block_last_q  <= energy_last_q;
      block_phi_q   <= energy_phi_q;
      for (int block = 0; block < int'(NumBlocks); block++) begin
        candidate_t pick;
        pick = '0;
        for (int offset = 0; offset < int'(BlockWidth); offset++) begin
          int eta;
          candidate_t item;
          eta  = block * int'(BlockWidth) + offset;
          item = '0;
          if (eta < int'(NumEta) && energy_cand_q[eta]) begin
            item.valid  = 1'b1;
            item.sat    = energy_sat_q[eta];
            item.eta    = eta_t'(eta);
            item.energy = energy_q[eta];
          end
          pick = pick | item;
        end
        block_q[block] <= pick;
      end
    end
  end

  // ROW ORDER
  // Keys are unique because the block number is their low part, so ties go to lower eta.
  function automatic logic beats(energy_t a, int a_block, energy_t b, int b_block);
    return a > b || (a == b && a_block < b_block);
  endfunction

  logic                                      order_valid_q;
  logic                                      order_first_q;
  logic                                      order_last_q;
  phi_t                                      order_phi_q;
  candidate_t [NumBlocks-1:0]                order_item_q;
  logic       [NumBlocks-1:0][NumBlocks-1:0] order_beaten_q;  // [b][a]: a beats b

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= block_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_q) begin
      order_first_q <= block_first_q;
      order_last_q  <= block_last_q;
      order_phi_q   <= block_phi_q;
      order_item_q  <= block_q;
      for (int b = 0; b < int'(NumBlocks); b++) begin
        for (int a = 0; a < int'(NumBlocks); a++) begin
          order_beaten_q[b][a] <= a != b && beats(block_q[a].energy, a, block_q[b].energy, b);
        end
      end
    end
  end

  logic                       row_valid_q;
  logic                       row_first_q;
  logic                       row_last_q;
  phi_t                       row_phi_q;
  candidate_t [NumBlocks-1:0] row_q;  // energy descending, then eta ascending

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= order_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_valid_q) begin
      row_first_q <= order_first_q;
      row_last_q  <= order_last_q;
      row_phi_q   <= order_phi_q;
      for (int rank = 0; rank < int'(NumBlocks); rank++) begin
        candidate_t item;
        item = '0;
        for (int b = 0; b < int'(NumBlocks); b++) begin
          if ($countones(order_beaten_q[b]) == rank) begin
            item = item | order_item_q[b];
          end
        end
        row_q[rank] <= item;
      end
    end
  end

  // TOP TWELVE
  // The list and the sorted row are merged by rank. Listed jets come from earlier rows, so they
  // win ties. Both inputs are sorted, so each comparison row is a thermometer and a position is
  // taken where it steps.
  jet_item_t [  NumJets-1:0]                list_q;
  jet_item_t [  NumJets-1:0]                list;
  jet_item_t [NumBlocks-1:0]                incoming;
  jet_item_t [  NumJets-1:0]                merged;
  logic      [  NumJets-1:0][NumBlocks-1:0] above;  // [i][j]: incoming j above listed i
  logic                                     list_valid_q;
  logic                                     busy_q;

  always_comb begin
    list = row_first_q ? '0 : list_q;
    for (int j = 0; j < int'(NumBlocks); j++) begin
      incoming[j].valid  = row_q[j].valid;
      incoming[j].sat    = row_q[j].sat;
      incoming[j].phi    = row_q[j].valid ? row_phi_q : '0;
      incoming[j].eta    = row_q[j].eta;
      incoming[j].energy = row_q[j].energy;
    end
    for (int i = 0; i < int'(NumJets); i++) begin
      for (int j = 0; j < int'(NumBlocks); j++) begin
        above[i][j] = incoming[j].energy > list[i].energy;
      end
    end

    for (int k = 0; k < int'(NumJets); k++) begin
      merged[k] = '0;
      for (int i = 0; i <= k; i++) begin
        int m;
        m = k - i;
        if (m <= int'(NumBlocks)) begin
          if ((m == 0 || above[i][m-1]) && (m == int'(NumBlocks) || !above[i][m])) begin
            merged[k] = merged[k] | list[i];
          end
        end
      end
      for (int j = 0; j < int'(NumBlocks) && j <= k; j++) begin
        int m;
        m = k - j;
        if ((m == 0 || !above[m-1][j]) && above[m][j]) begin
          merged[k] = merged[k] | incoming[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      list_q <= merged;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= 1'b0;
      busy_q       <= 1'b0;
    end else begin
      list_valid_q <= row_valid_q && row_last_q;
      if (in_valid_i && in_first_i) begin
        busy_q <= 1'b1;
      end else if (row_valid_q && row_last_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o       = busy_q;
  assign list_valid_o = list_valid_q;

  always_comb begin
    for (int i = 0; i < int'(NumJets); i++) begin
      list_valid_bits_o[i] = list_q[i].valid;
      list_energy_o[i]     = list_q[i].energy;
      list_phi_o[i]        = list_q[i].phi;
      list_eta_o[i]        = list_q[i].eta;
      list_sat_o[i]        = list_q[i].sat;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar block = 0; block < NumBlocks; block++) begin : g_block_check
    localparam int unsigned First = block * BlockWidth;
    localparam int unsigned Count = (NumEta - First < BlockWidth) ? NumEta - First : BlockWidth;
    assert property (@(posedge clk_i) disable iff (!rst_ni) energy_valid_q |-> $countones(
        energy_cand_q[First+:Count]
    ) <= 1)
    else $error("two candidates in eta %0d to %0d", First, First + Count - 1);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_first_i |-> !busy_q || (row_valid_q && row_last_q))
  else $error("next event's centres arrived before the list was complete");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> busy_q || in_first_i)
  else $error("centre row outside an event");

  // Valid entries in rank order
  for (genvar i = 1; i < NumJets; i++) begin : g_list_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_valid_q |-> !list_q[i].valid || (list_q[i-1].valid &&
        list_q[i-1].energy >= list_q[i].energy))
    else $error("jet list out of order at %0d", i);
  end
`endif

endmodule
