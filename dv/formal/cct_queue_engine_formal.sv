// Proof harness of one queue engine with free candidate rows and frame words.
module cct_queue_engine_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4,
    parameter int unsigned Depth = 32,
    localparam int unsigned NumEta3 = (NumEta + 2) / 3,
    localparam int unsigned Eta3Width = $clog2(NumEta3),
    localparam int unsigned ColWidth = Eta3Width + 2,
    localparam int unsigned LengthWidth = $clog2(NumEta + 1),
    localparam int unsigned NumBanks = 9
) (
    input logic clk_i,

    input logic                                           open_i,
    input logic           [            1:0]               open_copy_i,
    input logic                                           entry_valid_i,
    input cct_queue_row_t                                 entry_row_i,
    input logic           [LengthWidth-1:0]               entry_length_i,
    input logic           [     NumEta-1:0][ColWidth-1:0] entry_list_i,
    input cct_label_t     [   NumBanks-1:0]               rd_word_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta, Depth);
  localparam int unsigned Deadline = QueueDeadline;
  localparam int unsigned IssueLast = Deadline - 6;
  localparam int unsigned WriteLast = Deadline - 4;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ENGINE
  logic                                         busy;
  logic                                         close;
  logic      [         1:0]                     copy;
  logic      [NumBanks-1:0][QueuePhi3Width-1:0] rd_phi3;
  logic      [NumBanks-1:0][     Eta3Width-1:0] rd_eta3;
  logic      [NumBanks-1:0]                     wr_en;
  logic      [NumBanks-1:0][QueuePhi3Width-1:0] wr_phi3;
  logic      [NumBanks-1:0][     Eta3Width-1:0] wr_eta3;
  label_id_t                                    wr_id;

  cct_queue_engine #(
      .Cfg     (Cfg),
      .BreakRow(BreakRow4),
      .Deadline(Deadline)
  ) u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .open_i        (open_i),
      .open_copy_i   (open_copy_i),
      .entry_valid_i (entry_valid_i),
      .entry_row_i   (entry_row_i),
      .entry_length_i(entry_length_i),
      .entry_list_i  (entry_list_i),
      .busy_o        (busy),
      .close_o       (close),
      .copy_o        (copy),
      .rd_phi3_o     (rd_phi3),
      .rd_eta3_o     (rd_eta3),
      .rd_word_i     (rd_word_i),
      .wr_en_o       (wr_en),
      .wr_phi3_o     (wr_phi3),
      .wr_eta3_o     (wr_eta3),
      .wr_id_o       (wr_id)
  );

  // WINDOW REFERENCE
  // Window cycle of the open event, counted here independently of the engine.
  logic       window_q;
  logic [7:0] cycle_q;
  logic [7:0] cycle;
  logic       in_window;
  logic [7:0] pops_q;  // pops issued in the window so far

  assign in_window = open_i || window_q;
  assign cycle     = open_i ? '0 : cycle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      cycle_q  <= '0;
      pops_q   <= '0;
    end else begin
      if (open_i) begin
        window_q <= 1'b1;
        cycle_q  <= 8'd1;
      end else if (window_q && cycle_q == 8'(Deadline - 1)) begin
        window_q <= 1'b0;
        cycle_q  <= '0;
      end else if (window_q) begin
        cycle_q <= cycle_q + 8'd1;
      end
      if (open_i) begin
        pops_q <= 8'(u_engine.issue);
      end else if (u_engine.issue) begin
        pops_q <= pops_q + 8'd1;
      end
    end
  end

  // ENVIRONMENT
  // An engine opens only when idle, and candidate rows come in presentation cycles 2 to 72 of
  // its window, as cct_queue drives it.
  always_comb begin
    if (rst_ni) begin
      assume (!open_i || !busy);
      assume (!entry_valid_i || (window_q && !open_i && cycle_q >= 8'd2 && cycle_q <= 8'(NumPhi)));
      assume (!entry_valid_i || (entry_length_i != '0 && entry_length_i <= LengthWidth'(NumEta)));
      assume (entry_row_i.phim != 2'd3 && entry_row_i.phi3 < QueuePhi3Width'(NumPhi / 3));
      for (int j = 0; j < int'(NumEta); j++) begin
        assume (entry_list_i[j][1:0] != 2'd3 &&
                3 * int'(entry_list_i[j][ColWidth-1:2]) + int'(entry_list_i[j][1:0]) < int'(NumEta));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Budget and deadline
      assert (pops_q <= 8'(PopBudget));
      assert (!u_engine.issue || (in_window && cycle <= 8'(IssueLast) && pops_q < 8'(PopBudget)));

      // Frame writes and pushes stay inside the window
      assert (wr_en == '0 || (window_q && cycle_q <= 8'(WriteLast)));
      assert (u_engine.push_valid_q == '0 || in_window);

      // The engine's window is the reference window
      assert (busy == window_q);
      assert (cycle_q < 8'(Deadline) && (window_q || cycle_q == '0));
      assert (!window_q || (u_engine.cycle_q == cycle_q && u_engine.pops_q == pops_q));
      assert (close == (window_q && cycle_q == 8'(Deadline - 1)));

      // Idle outside the window, so empty when the next event opens
      if (!window_q) begin
        assert (u_engine.fifo_count == '0 && u_engine.side_count == '0);
        assert (!u_engine.stage_busy && u_engine.pops_q == '0);
        assert (!u_engine.rx_valid_q && !u_engine.w_valid_q);
        assert (u_engine.w_raise_q == '0 && u_engine.push_valid_q == '0);
      end
    end
  end

endmodule
