// Queue label frame, two event copies of nine flop banks by (phi mod 3, eta mod 3).
module cct_queue_frame
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumEta = Cfg.num_eta,
    localparam int unsigned NumPhi3 = NumPhi / 3,
    localparam int unsigned NumEta3 = (NumEta + 2) / 3,
    localparam int unsigned Phi3Width = $clog2(NumPhi3),
    localparam int unsigned Eta3Width = $clog2(NumEta3),
    localparam int unsigned NumBanks = 9
) (
    input logic clk_i,
    input logic rst_ni,  // only qualifies the checks
    input logic copy_i,  // copy of the event in its window

    // Rows of the last sweep
    input logic                       row_we_i,
    input logic       [Phi3Width-1:0] row_phi3_i,
    input logic       [          1:0] row_phim_i,
    input cct_label_t [   NumEta-1:0] row_i,

    // Pop neighbourhood, one word per bank
    input  logic       [NumBanks-1:0][Phi3Width-1:0] pop_rd_phi3_i,
    input  logic       [NumBanks-1:0][Eta3Width-1:0] pop_rd_eta3_i,
    output cct_label_t [NumBanks-1:0]                pop_word_o,
    input  logic       [NumBanks-1:0]                pop_we_i,
    input  logic       [NumBanks-1:0][Phi3Width-1:0] pop_wr_phi3_i,
    input  logic       [NumBanks-1:0][Eta3Width-1:0] pop_wr_eta3_i,
    input  label_id_t                                pop_id_i,

    // Final-label readout
    input  logic                       read_copy_i,
    input  logic       [Phi3Width-1:0] read_phi3_i,
    input  logic       [          1:0] read_phim_i,
    output cct_label_t [   NumEta-1:0] read_row_o
);

  localparam int unsigned LabelBits = $bits(cct_label_t);

  // STORAGE
  cct_label_t pop_word[2][NumBanks];
  cct_label_t read_word[2][3][NumEta];

  for (genvar cp = 0; cp < 2; cp++) begin : g_copy
    for (genvar pb = 0; pb < 3; pb++) begin : g_phi
      for (genvar eb = 0; eb < 3; eb++) begin : g_eta
        localparam int unsigned Bank = 3 * pb + eb;
        localparam int unsigned Cols = (NumEta - eb + 2) / 3;

        // Each bank stays below the 4,096-bit limit for plain flop arrays.
        logic [NumPhi3-1:0][NumEta3-1:0][LabelBits-1:0] words_q;

        always_ff @(posedge clk_i) begin
          for (int r = 0; r < NumPhi3; r++) begin
            for (int e = 0; e < Cols; e++) begin
              if (row_we_i && copy_i == 1'(cp) && row_phim_i == 2'(pb) &&
                  row_phi3_i == Phi3Width'(r)) begin
                words_q[r][e] <= row_i[3*e+eb];
              end else if (pop_we_i[Bank] && copy_i == 1'(cp) &&
                           pop_wr_phi3_i[Bank] == Phi3Width'(r) &&
                           pop_wr_eta3_i[Bank] == Eta3Width'(e)) begin
                words_q[r][e][LabelBits-2:0] <= {1'b1, pop_id_i};
              end
            end
          end
        end

        assign pop_word[cp][Bank] = words_q[pop_rd_phi3_i[Bank]][pop_rd_eta3_i[Bank]];

        for (genvar e = 0; e < Cols; e++) begin : g_col
          assign read_word[cp][pb][3*e+eb] = words_q[read_phi3_i][e];
        end
      end
    end
  end

  // READ PORTS
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pop_word_o[b] = pop_word[copy_i][b];
    end
    for (int e = 0; e < NumEta; e++) begin
      read_row_o[e] = read_word[read_copy_i][read_phim_i][e];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Whole-frame view for checks that span banks
  cct_label_t view[2][NumPhi][NumEta];

  for (genvar cp = 0; cp < 2; cp++) begin : g_view_copy
    for (genvar phi = 0; phi < NumPhi; phi++) begin : g_view_phi
      for (genvar eta = 0; eta < NumEta; eta++) begin : g_view_eta
        assign view[cp][phi][eta] = g_copy[cp].g_phi[phi%3].g_eta[eta%3].words_q[phi/3][eta/3];
      end
    end
  end

  logic [NumBanks-1:0] pop_grows;
  logic [NumBanks-1:0] pop_apart;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      cct_label_t current;
      current = view[copy_i][3*int'(pop_wr_phi3_i[b])+b/3][3*int'(pop_wr_eta3_i[b])+b%3];
      pop_grows[b] = current.mask && (!current.valid || current.id < pop_id_i);
      pop_apart[b] = !(row_we_i && row_phim_i == 2'(b / 3) && row_phi3_i == pop_wr_phi3_i[b]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_we_i & ~pop_grows) == '0)
  else $error("pop write would lower a label or leave the mask");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_we_i & ~pop_apart) == '0)
  else $error("pop write into the row being written by the sweep");

  for (genvar e = 0; e < NumEta; e++) begin : g_row_mask
    assert property (@(posedge clk_i) disable iff (!rst_ni) row_we_i && row_i[e].valid |-> row_i[e].mask)
    else $error("sweep row carries a label outside the mask at eta %0d", e);
  end
`endif

endmodule
