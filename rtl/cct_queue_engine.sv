// Queue engine that propagates the labels of one event at a time until the deadline.
module cct_queue_engine
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned BreakRow = BreakRow4,
    parameter int unsigned Deadline = QueueDeadline,
    localparam int unsigned NumEta = Cfg.num_eta,
    localparam int unsigned NumEta3 = (NumEta + 2) / 3,
    localparam int unsigned Eta3Width = $clog2(NumEta3),
    localparam int unsigned ColWidth = Eta3Width + 2,
    localparam int unsigned LengthWidth = $clog2(NumEta + 1),
    localparam int unsigned NumBanks = 9,
    localparam int unsigned CopyWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Next event's window opens
    input logic                 open_i,
    input logic [CopyWidth-1:0] open_copy_i,

    // Candidate rows of the event
    input logic                                           entry_valid_i,
    input cct_queue_row_t                                 entry_row_i,
    input logic           [LengthWidth-1:0]               entry_length_i,
    input logic           [     NumEta-1:0][ColWidth-1:0] entry_list_i,

    // Window
    output logic                 busy_o,
    output logic                 close_o,
    output logic [CopyWidth-1:0] copy_o,

    // Frame copy of the event
    output logic       [NumBanks-1:0][QueuePhi3Width-1:0] rd_phi3_o,
    output logic       [NumBanks-1:0][     Eta3Width-1:0] rd_eta3_o,
    input  cct_label_t [NumBanks-1:0]                     rd_word_i,
    output logic       [NumBanks-1:0]                     wr_en_o,
    output logic       [NumBanks-1:0][QueuePhi3Width-1:0] wr_phi3_o,
    output logic       [NumBanks-1:0][     Eta3Width-1:0] wr_eta3_o,
    output label_id_t                                     wr_id_o
);

  // CONSTANTS
  localparam int unsigned Pushes = 8;  // pushes per cycle
  localparam int unsigned StageRows = 8;
  localparam int unsigned SideDepth = 16;
  localparam int unsigned FifoDepth = Cfg.queue_depth;
  localparam int unsigned Budget = Cfg.pop_budget;
  localparam int unsigned WindowLast = Deadline - 1;
  localparam int unsigned IssueLast = Deadline - 6;
  localparam int unsigned SideLast = NumPhi - 1;  // last cycle that sends row b_4 aside
  localparam int unsigned CycleWidth = $clog2(Deadline);
  localparam int unsigned TakeWidth = $clog2(Pushes + 1);
  localparam int unsigned PopCountWidth = $clog2(Budget + 1);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned SideCountWidth = $clog2(SideDepth + 1);

  typedef logic [CycleWidth-1:0] cycle_t;

  // ADDRESSES
  typedef struct packed {
    logic [Eta3Width-1:0] eta3;
    logic [1:0]           etam;
  } col_addr_t;

  typedef struct packed {
    cct_queue_row_t row;
    col_addr_t      col;
  } tower_addr_t;

  localparam int unsigned AddrWidth = $bits(tower_addr_t);
  localparam cct_queue_row_t RowBreak = queue_row(BreakRow);
  localparam col_addr_t ColLast = '{
      eta3: Eta3Width'((NumEta - 1) / 3),
      etam: 2'((NumEta - 1) % 3)
  };

  // Neighbour columns beyond the eta edges are marked absent by the caller.
  function automatic col_addr_t col_next(col_addr_t col);
    col_addr_t next;
    next = col;
    if (col.etam == 2'd2) begin
      next.etam = 2'd0;
      next.eta3 = col.eta3 + 1'b1;
    end else begin
      next.etam = col.etam + 2'd1;
    end
    return next;
  endfunction

  function automatic col_addr_t col_prev(col_addr_t col);
    col_addr_t prev;
    prev = col;
    if (col.etam == 2'd0) begin
      prev.etam = 2'd2;
      prev.eta3 = (col.eta3 == '0) ? '0 : col.eta3 - 1'b1;
    end else begin
      prev.etam = col.etam - 2'd1;
    end
    return prev;
  endfunction

  // WINDOW
  logic                   active_q;
  cycle_t                 cycle_q;
  cycle_t                 cycle;
  logic                   in_window;
  logic                   close;
  logic   [CopyWidth-1:0] copy_q;

  assign cycle     = open_i ? '0 : cycle_q;
  assign in_window = open_i || active_q;
  assign close     = active_q && cycle_q == cycle_t'(WindowLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cycle_q  <= '0;
      copy_q   <= '0;
    end else if (open_i) begin
      active_q <= 1'b1;
      cycle_q  <= cycle_t'(1);
      copy_q   <= open_copy_i;
    end else if (close) begin
      active_q <= 1'b0;
      cycle_q  <= '0;
    end else if (active_q) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign busy_o  = active_q;
  assign close_o = close;
  assign copy_o  = copy_q;

  // STAGING
  logic        [TakeWidth-1:0] stage_take;
  logic        [TakeWidth-1:0] stage_count;
  tower_addr_t [   Pushes-1:0] stage_items;
  logic                        stage_busy;

  cct_queue_stage #(
      .Rows        (StageRows),
      .Items       (Pushes),
      .ListLength  (NumEta),
      .KeyWidth    ($bits(cct_queue_row_t)),
      .ElementWidth(ColWidth),
      .MaxTotal    ((NumPhi - 1) * NumEta)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (close),
      .row_valid_i (entry_valid_i),
      .row_key_i   (entry_row_i),
      .row_length_i(entry_length_i),
      .row_list_i  (entry_list_i),
      .take_i      (stage_take),
      .item_count_o(stage_count),
      .items_o     (stage_items),
      .busy_o      (stage_busy)
  );

  // FIFO AND SIDE BUFFER
  logic                             fifo_rd;
  logic        [     TakeWidth-1:0] fifo_wr_count;
  tower_addr_t [        Pushes-1:0] fifo_wr_data;
  tower_addr_t                      fifo_head;
  logic        [FifoCountWidth-1:0] fifo_count;
  logic                             side_rd;
  logic        [     TakeWidth-1:0] side_wr_count;
  col_addr_t   [        Pushes-1:0] side_wr_data;
  col_addr_t                        side_head;
  logic        [SideCountWidth-1:0] side_count;

  cct_queue_fifo #(
      .Depth(FifoDepth),
      .Width(AddrWidth),
      .Ports(Pushes)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (close),
      .rd_i      (fifo_rd),
      .wr_count_i(fifo_wr_count),
      .wr_data_i (fifo_wr_data),
      .head_o    (fifo_head),
      .count_o   (fifo_count)
  );

  // Every side entry is in the break row, so only its column is kept.
  cct_queue_fifo #(
      .Depth(SideDepth),
      .Width(ColWidth),
      .Ports(Pushes)
  ) u_side (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (close),
      .rd_i      (side_rd),
      .wr_count_i(side_wr_count),
      .wr_data_i (side_wr_data),
      .head_o    (side_head),
      .count_o   (side_count)
  );

  // ISSUE
  logic        [PopCountWidth-1:0] pops_q;
  logic                            issue_open;
  logic                            side_go;
  logic                            issue;
  tower_addr_t                     issue_addr;

  // The FIFO head issues without the check that its rows r - 1 to r + 1 are written, because
  // every entry meets that rule from the cycle after its push. An assertion keeps the claim.
  assign issue_open = in_window && cycle <= cycle_t'(IssueLast) && pops_q < PopCountWidth'(Budget);
  assign side_go = cycle >= cycle_t'(NumPhi) && side_count != '0;
  assign side_rd = issue_open && side_go;
  assign fifo_rd = issue_open && !side_go && fifo_count != '0;
  assign issue = side_rd || fifo_rd;
  assign issue_addr = side_go ? '{row: RowBreak, col: side_head} : fifo_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (close) begin
      pops_q <= '0;
    end else if (issue) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  // NEIGHBOURHOOD
  // Bank addresses are worked out in the issue cycle to keep the frame read short.
  cct_queue_row_t [         2:0]                     nb_row;  // phi - 1, phi, phi + 1
  col_addr_t      [         2:0]                     nb_col;  // eta - 1, eta, eta + 1
  logic           [         2:0]                     nb_col_ok;
  logic           [         2:0][QueuePhi3Width-1:0] bank_phi3;
  logic           [         2:0][     Eta3Width-1:0] bank_eta3;
  logic           [         2:0]                     bank_col_ok;
  logic                                              rx_valid_q;
  logic           [NumBanks-1:0][QueuePhi3Width-1:0] rx_phi3_q;
  logic           [NumBanks-1:0][     Eta3Width-1:0] rx_eta3_q;
  logic           [NumBanks-1:0]                     rx_col_ok_q;
  logic           [         3:0]                     rx_center_q;
  logic           [  Pushes-1:0][               3:0] rx_nb_bank_q;
  tower_addr_t    [  Pushes-1:0]                     rx_nb_addr_q;

  always_comb begin
    nb_row[0]    = queue_row_prev(issue_addr.row);
    nb_row[1]    = issue_addr.row;
    nb_row[2]    = queue_row_next(issue_addr.row);
    nb_col[0]    = col_prev(issue_addr.col);
    nb_col[1]    = issue_addr.col;
    nb_col[2]    = col_next(issue_addr.col);
    nb_col_ok[0] = issue_addr.col != '0;
    nb_col_ok[1] = 1'b1;
    nb_col_ok[2] = issue_addr.col != ColLast;

    // The three rows and the three columns each cover every residue once.
    for (int p = 0; p < 3; p++) begin
      bank_phi3[p]   = nb_row[1].phi3;
      bank_eta3[p]   = nb_col[1].eta3;
      bank_col_ok[p] = 1'b1;
      for (int d = 0; d < 3; d++) begin
        if (nb_row[d].phim == 2'(p)) begin
          bank_phi3[p] = nb_row[d].phi3;
        end
        if (nb_col[d].etam == 2'(p)) begin
          bank_eta3[p]   = nb_col[d].eta3;
          bank_col_ok[p] = nb_col_ok[d];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < int'(NumBanks); b++) begin
      rx_phi3_q[b]   <= bank_phi3[b/3];
      rx_eta3_q[b]   <= bank_eta3[b%3];
      rx_col_ok_q[b] <= bank_col_ok[b%3];
    end
    rx_center_q <= 4'(issue_addr.row.phim) * 4'd3 + 4'(issue_addr.col.etam);

    // Neighbour order: phi - 1 row, then eta - 1 and eta + 1 beside, then phi + 1 row.
    for (int n = 0; n < int'(Pushes); n++) begin
      int dp;
      int de;
      int k;
      k  = (n < 4) ? n : n + 1;
      dp = k / 3;
      de = k % 3;
      rx_nb_bank_q[n] <= 4'(nb_row[dp].phim) * 4'd3 + 4'(nb_col[de].etam);
      rx_nb_addr_q[n] <= '{row: nb_row[dp], col: nb_col[de]};
    end
  end

  assign rd_phi3_o = rx_phi3_q;
  assign rd_eta3_o = rx_eta3_q;

  // POP READ AND RAISE
  cct_label_t  [NumBanks-1:0]                     word;
  label_id_t                                      pop_id;
  logic        [NumBanks-1:0]                     raise;
  logic        [  Pushes-1:0]                     nb_raise;
  logic                                           w_valid_q;
  label_id_t                                      w_id_q;
  logic        [NumBanks-1:0]                     w_we_q;
  logic        [NumBanks-1:0][QueuePhi3Width-1:0] w_phi3_q;
  logic        [NumBanks-1:0][     Eta3Width-1:0] w_eta3_q;
  logic        [  Pushes-1:0]                     w_raise_q;
  tower_addr_t [  Pushes-1:0]                     w_nb_q;

  // The pop one cycle ahead writes the frame at the end of this cycle, so its raises are taken
  // from the write stage. Older pops are already in the frame.
  always_comb begin
    for (int b = 0; b < int'(NumBanks); b++) begin
      word[b] = rd_word_i[b];
      if (w_valid_q && w_we_q[b] && w_phi3_q[b] == rx_phi3_q[b] && w_eta3_q[b] == rx_eta3_q[b])
      begin
        word[b].valid = 1'b1;
        word[b].id    = w_id_q;
      end
    end

    pop_id = word[rx_center_q].id;

    for (int b = 0; b < int'(NumBanks); b++) begin
      raise[b] = rx_valid_q && 4'(b) != rx_center_q && rx_col_ok_q[b] && word[b].mask &&
          (!word[b].valid || word[b].id < pop_id);
    end

    for (int n = 0; n < int'(Pushes); n++) begin
      nb_raise[n] = rx_valid_q && raise[rx_nb_bank_q[n]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_we_q    <= '0;
      w_raise_q <= '0;
    end else begin
      w_valid_q <= rx_valid_q;
      w_we_q    <= raise;
      w_raise_q <= nb_raise;
    end
  end

  always_ff @(posedge clk_i) begin
    w_id_q   <= pop_id;
    w_phi3_q <= rx_phi3_q;
    w_eta3_q <= rx_eta3_q;
    w_nb_q   <= rx_nb_addr_q;
  end

  assign wr_en_o   = w_we_q;
  assign wr_phi3_o = w_phi3_q;
  assign wr_eta3_o = w_eta3_q;
  assign wr_id_o   = w_id_q;

  // PUSH LIST
  // Built one cycle ahead of the pushes: the raises of the pop in the write stage, then staging
  // candidates up to the cycle's budget.
  logic        [   Pushes-1:0][TakeWidth-1:0] pop_rank;
  logic        [TakeWidth-1:0]                pop_count;
  tower_addr_t [   Pushes-1:0]                pop_items;
  logic        [   Pushes-1:0]                push_valid_q;
  tower_addr_t [   Pushes-1:0]                push_q;

  always_comb begin
    pop_count = '0;
    for (int n = 0; n < int'(Pushes); n++) begin
      pop_rank[n] = pop_count;
      pop_count   = pop_count + TakeWidth'(w_raise_q[n]);
    end

    for (int j = 0; j < int'(Pushes); j++) begin
      pop_items[j] = '0;
      for (int n = j; n < int'(Pushes); n++) begin
        if (w_raise_q[n] && pop_rank[n] == TakeWidth'(j)) begin
          pop_items[j] = pop_items[j] | w_nb_q[n];
        end
      end
    end

    stage_take = (in_window && cycle != cycle_t'(WindowLast)) ? TakeWidth'(Pushes) - pop_count : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= '0;
    end else begin
      for (int j = 0; j < int'(Pushes); j++) begin
        push_valid_q[j] <= TakeWidth'(j) < pop_count + stage_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < int'(Pushes); j++) begin
      push_q[j] <= (TakeWidth'(j) < pop_count) ? pop_items[j] : stage_items[TakeWidth'(j)-pop_count];
    end
  end

  // PUSHES
  // A push into the break row goes aside until the last row of pass 4 is written.
  logic [        Pushes-1:0]                to_side;
  logic [        Pushes-1:0]                to_fifo;
  logic [     TakeWidth-1:0]                side_n;
  logic [     TakeWidth-1:0]                fifo_n;
  logic [        Pushes-1:0][TakeWidth-1:0] side_rank;
  logic [        Pushes-1:0][TakeWidth-1:0] fifo_rank;
  logic [SideCountWidth-1:0]                side_room;
  logic [FifoCountWidth-1:0]                fifo_room;
  logic                                     side_drop;
  logic                                     fifo_drop;

  always_comb begin
    side_n = '0;
    fifo_n = '0;
    for (int j = 0; j < int'(Pushes); j++) begin
      to_side[j]   = push_valid_q[j] && push_q[j].row == RowBreak && cycle <= cycle_t'(SideLast);
      to_fifo[j]   = push_valid_q[j] && !to_side[j];
      side_rank[j] = side_n;
      fifo_rank[j] = fifo_n;
      side_n       = side_n + TakeWidth'(to_side[j]);
      fifo_n       = fifo_n + TakeWidth'(to_fifo[j]);
    end

    for (int j = 0; j < int'(Pushes); j++) begin
      side_wr_data[j] = '0;
      fifo_wr_data[j] = '0;
      for (int n = j; n < int'(Pushes); n++) begin
        if (to_side[n] && side_rank[n] == TakeWidth'(j)) begin
          side_wr_data[j] = side_wr_data[j] | push_q[n].col;
        end
        if (to_fifo[n] && fifo_rank[n] == TakeWidth'(j)) begin
          fifo_wr_data[j] = fifo_wr_data[j] | push_q[n];
        end
      end
    end

    // A pop issued in this cycle has already left its buffer when the pushes arrive. The issue
    // settles late, so both outcomes are compared and it only selects.
    side_room = SideCountWidth'(SideDepth) - side_count;
    fifo_room = FifoCountWidth'(FifoDepth) - fifo_count;
    side_drop = side_rd ? SideCountWidth'(side_n) > side_room + 1'b1
                        : SideCountWidth'(side_n) > side_room;
    fifo_drop = fifo_rd ? FifoCountWidth'(fifo_n) > fifo_room + 1'b1
                        : FifoCountWidth'(fifo_n) > fifo_room;
    side_wr_count = side_drop ? TakeWidth'(side_room) + TakeWidth'(side_rd) : side_n;
    fifo_wr_count = fifo_drop ? TakeWidth'(fifo_room) + TakeWidth'(fifo_rd) : fifo_n;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Deadline > NumPhi + 6 && BreakRow < NumPhi)
    else $fatal(1, "queue deadline %0d or break row %0d out of range", Deadline, BreakRow);
  end

  // Presentation cycle of a row
  function automatic int presented(int phi);
    return (int'(BreakRow) - phi + 2 * int'(NumPhi)) % int'(NumPhi);
  endfunction

  int   head_phi;
  logic head_ready;

  always_comb begin
    head_phi = 3 * int'(fifo_head.row.phi3) + int'(fifo_head.row.phim);
    head_ready = int'(cycle) >= int'(NumPhi) ||
        (presented(head_phi + int'(NumPhi) - 1) < int'(cycle) &&
         presented(head_phi) < int'(cycle) && presented(head_phi + 1) < int'(cycle));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_window && fifo_count != '0 |-> head_ready)
  else $error("FIFO head needs a row that is not written yet");

  // Engine idle at next open
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_i |-> !active_q && !rx_valid_q && !w_valid_q && push_valid_q == '0 && fifo_count == '0 &&
      side_count == '0 && !stage_busy && pops_q == '0)
  else $error("queue engine not idle when its next event opens");

  assert property (@(posedge clk_i) disable iff (!rst_ni) open_i |-> ##(WindowLast) close)
  else $error("queue window did not close on time");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close |=> !rx_valid_q && !w_valid_q && push_valid_q == '0)
  else $error("queue work left in flight after the window");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> active_q && cycle_q >= cycle_t'(2) && cycle_q <= cycle_t'(NumPhi))
  else $error("candidate row outside the presentation cycles");

  // Pop budget and issue
  assert property (@(posedge clk_i) disable iff (!rst_ni) pops_q <= PopCountWidth'(Budget))
  else $error("pop budget exceeded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> pops_q < PopCountWidth'(Budget) && cycle <= cycle_t'(IssueLast))
  else $error("pop issued outside the budget or the issue cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_q |-> word[rx_center_q].valid)
  else $error("popped tower has no label");

  assert property (@(posedge clk_i) disable iff (!rst_ni) side_rd |-> cycle >= cycle_t'(NumPhi))
  else $error("side buffer served before the last row was written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_q != '0 |-> in_window)
  else $error("push outside the window");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_q |-> w_we_q == '0)
  else $error("frame write from an idle engine");

  // Proof properties
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> in_window)
  else $error("pop issued outside the window");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_we_q != '0 |-> active_q && cycle_q <= cycle_t'(Deadline - 4))
  else $error("frame write after window cycle %0d", Deadline - 4);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_q |-> fifo_count == '0 && side_count == '0 && !stage_busy && pops_q == '0 &&
      !rx_valid_q && !w_valid_q && w_raise_q == '0 && push_valid_q == '0)
  else $error("queue engine holds work outside its window");
`endif

endmodule
