// Queue label frame, three event copies of nine flop banks by (phi mod 3, eta mod 3).
module cct_queue_frame
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned Copies = 3,
    parameter int unsigned Engines = 2,
    localparam int unsigned NumEta = Cfg.num_eta,
    localparam int unsigned NumPhi3 = NumPhi / 3,
    localparam int unsigned NumEta3 = (NumEta + 2) / 3,
    localparam int unsigned Phi3Width = QueuePhi3Width,
    localparam int unsigned Eta3Width = $clog2(NumEta3),
    localparam int unsigned CopyWidth = $clog2(Copies),
    localparam int unsigned NumBanks = 9
) (
    input logic clk_i,
    input logic rst_ni, // only qualifies the checks

    // Rows of the last sweep
    input logic                       row_we_i,
    input logic       [CopyWidth-1:0] row_copy_i,
    input logic       [Phi3Width-1:0] row_phi3_i,
    input logic       [          1:0] row_phim_i,
    input cct_label_t [   NumEta-1:0] row_i,

    // Pop neighbourhoods
    input  logic       [Engines-1:0]                               engine_busy_i,
    input  logic       [Engines-1:0][CopyWidth-1:0]                engine_copy_i,
    input  logic       [Engines-1:0][ NumBanks-1:0][Phi3Width-1:0] pop_rd_phi3_i,
    input  logic       [Engines-1:0][ NumBanks-1:0][Eta3Width-1:0] pop_rd_eta3_i,
    output cct_label_t [Engines-1:0][ NumBanks-1:0]                pop_word_o,
    input  logic       [Engines-1:0][ NumBanks-1:0]                pop_we_i,
    input  logic       [Engines-1:0][ NumBanks-1:0][Phi3Width-1:0] pop_wr_phi3_i,
    input  logic       [Engines-1:0][ NumBanks-1:0][Eta3Width-1:0] pop_wr_eta3_i,
    input  label_id_t  [Engines-1:0]                               pop_id_i,

    // Final-label readout
    input  logic       [CopyWidth-1:0] read_copy_i,
    input  logic       [Phi3Width-1:0] read_phi3_i,
    input  logic       [          1:0] read_phim_i,
    output cct_label_t [   NumEta-1:0] read_row_o
);

  localparam int unsigned LabelBits = $bits(cct_label_t);
  localparam int unsigned EngineWidth = (Engines > 1) ? $clog2(Engines) : 1;

  // OWNERS
  // A copy takes its pop addresses from the engine whose event it holds. Both selects come from
  // registers, so the address mux sits ahead of the bank read at little cost.
  logic [Copies-1:0][EngineWidth-1:0] owner;
  logic [Copies-1:0]                  owned;

  always_comb begin
    for (int cp = 0; cp < int'(Copies); cp++) begin
      owner[cp] = '0;
      owned[cp] = 1'b0;
      for (int en = 0; en < int'(Engines); en++) begin
        if (engine_busy_i[en] && engine_copy_i[en] == CopyWidth'(cp)) begin
          owner[cp] = EngineWidth'(en);
          owned[cp] = 1'b1;
        end
      end
    end
  end

  // STORAGE
  cct_label_t pop_word[Copies][NumBanks];
  cct_label_t read_word[Copies][3][NumEta];

  for (genvar cp = 0; cp < Copies; cp++) begin : g_copy
    for (genvar pb = 0; pb < 3; pb++) begin : g_phi
      for (genvar eb = 0; eb < 3; eb++) begin : g_eta
        localparam int unsigned Bank = 3 * pb + eb;
        localparam int unsigned Cols = (NumEta - eb + 2) / 3;

        logic      [Phi3Width-1:0] rd_phi3;
        logic      [Eta3Width-1:0] rd_eta3;
        logic                      we;
        logic      [Phi3Width-1:0] wr_phi3;
        logic      [Eta3Width-1:0] wr_eta3;
        label_id_t                 wr_id;

        assign rd_phi3 = pop_rd_phi3_i[owner[cp]][Bank];
        assign rd_eta3 = pop_rd_eta3_i[owner[cp]][Bank];
        assign we      = owned[cp] && pop_we_i[owner[cp]][Bank];
        assign wr_phi3 = pop_wr_phi3_i[owner[cp]][Bank];
        assign wr_eta3 = pop_wr_eta3_i[owner[cp]][Bank];
        assign wr_id   = pop_id_i[owner[cp]];

        // Each bank stays below the 4,096-bit limit for plain flop arrays.
        logic [NumPhi3-1:0][NumEta3-1:0][LabelBits-1:0] words_q;

        always_ff @(posedge clk_i) begin
          for (int r = 0; r < NumPhi3; r++) begin
            for (int e = 0; e < Cols; e++) begin
              if (row_we_i && row_copy_i == CopyWidth'(cp) && row_phim_i == 2'(pb) &&
                  row_phi3_i == Phi3Width'(r)) begin
                words_q[r][e] <= row_i[3*e+eb];
              end else if (we && wr_phi3 == Phi3Width'(r) && wr_eta3 == Eta3Width'(e)) begin
                words_q[r][e][LabelBits-2:0] <= {1'b1, wr_id};
              end
            end
          end
        end

        assign pop_word[cp][Bank] = words_q[rd_phi3][rd_eta3];

        for (genvar e = 0; e < Cols; e++) begin : g_col
          assign read_word[cp][pb][3*e+eb] = words_q[read_phi3_i][e];
        end
      end
    end
  end

  // READ PORTS
  always_comb begin
    for (int en = 0; en < int'(Engines); en++) begin
      for (int b = 0; b < int'(NumBanks); b++) begin
        pop_word_o[en][b] = pop_word[engine_copy_i[en]][b];
      end
    end
    for (int e = 0; e < int'(NumEta); e++) begin
      read_row_o[e] = read_word[read_copy_i][read_phim_i][e];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Copies <= (1 << CopyWidth) && Engines < Copies)
    else $fatal(1, "frame copies and engines out of range");
  end

  // Whole-frame check view
  cct_label_t view[Copies][NumPhi][NumEta];

  for (genvar cp = 0; cp < Copies; cp++) begin : g_view_copy
    for (genvar phi = 0; phi < NumPhi; phi++) begin : g_view_phi
      for (genvar eta = 0; eta < NumEta; eta++) begin : g_view_eta
        assign view[cp][phi][eta] = g_copy[cp].g_phi[phi%3].g_eta[eta%3].words_q[phi/3][eta/3];
      end
    end
  end

  logic [Engines-1:0][NumBanks-1:0] pop_grows;
  logic [Engines-1:0][NumBanks-1:0] pop_apart;

  always_comb begin
    for (int en = 0; en < int'(Engines); en++) begin
      for (int b = 0; b < int'(NumBanks); b++) begin
        cct_label_t current;
        int         phi;
        int         eta;
        phi = 3 * int'(pop_wr_phi3_i[en][b]) + b / 3;
        eta = 3 * int'(pop_wr_eta3_i[en][b]) + b % 3;
        current = (phi < int'(NumPhi) && eta < int'(NumEta)) ? view[engine_copy_i[en]][phi][eta] : '0;
        pop_grows[en][b] = current.mask && (!current.valid || current.id < pop_id_i[en]);
        pop_apart[en][b] = !(row_we_i && row_copy_i == engine_copy_i[en] &&
            row_phim_i == 2'(b / 3) && row_phi3_i == pop_wr_phi3_i[en][b]);
      end
    end
  end

  for (genvar en = 0; en < Engines; en++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_we_i[en] != '0 |-> engine_busy_i[en])
    else $error("frame write from idle engine %0d", en);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_we_i[en] & ~pop_grows[en]) == '0)
    else $error("pop write of engine %0d would lower a label or leave the mask", en);

    assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_we_i[en] & ~pop_apart[en]) == '0)
    else $error("pop write of engine %0d into the row being written by the sweep", en);
  end

  for (genvar cp = 0; cp < Copies; cp++) begin : g_copy_check
    logic [Engines-1:0] holders;

    for (genvar en = 0; en < Engines; en++) begin : g_holder
      assign holders[en] = engine_busy_i[en] && engine_copy_i[en] == CopyWidth'(cp);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(holders) <= 1)
    else $error("two queue engines share frame copy %0d", cp);
  end

  for (genvar e = 0; e < NumEta; e++) begin : g_row_mask
    assert property (@(posedge clk_i) disable iff (!rst_ni) row_we_i && row_i[e].valid |-> row_i[e].mask)
    else $error("sweep row carries a label outside the mask at eta %0d", e);
  end
`endif

endmodule
