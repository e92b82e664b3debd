// Bounded breadth-first label propagation after the last sweep, and the final-label readout.
module cct_queue
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_label_t [Cfg.num_eta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [6:0] index;
      cct_label_t [Cfg.num_eta-1:0] tower;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    // Rows of the last sweep, row 71 first
    input logic     in_valid_i,
    input in_row_t  in_row_i,
    input cct_tag_t in_tag_i,

    // Final labels
    output logic     out_valid_o,
    output out_row_t out_row_o,
    output cct_tag_t out_tag_o,

    // Unconverged flag
    output logic             flag_valid_o,
    output cct_flag_report_t flag_o
);

  // CONSTANTS
  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned NumPhi3 = NumPhi / 3;
  localparam int unsigned NumEta3 = (NumEta + 2) / 3;
  localparam int unsigned Phi3Width = $clog2(NumPhi3);
  localparam int unsigned Eta3Width = $clog2(NumEta3);
  localparam int unsigned NumBanks = 9;
  localparam int unsigned Pushes = 8;  // pushes per cycle
  localparam int unsigned StageRows = 8;
  localparam int unsigned SideDepth = 16;
  localparam int unsigned FifoDepth = Cfg.queue_depth;
  localparam int unsigned Budget = Cfg.pop_budget;
  localparam int unsigned WindowLast = QueueWindow - 1;
  localparam int unsigned IssueLast = 84;
  localparam int unsigned SideLast = NumPhi - 1;  // last cycle that sends row 71 aside
  localparam int unsigned ReadFirst = NumPhi - 4;  // first row read out
  localparam int unsigned PopWriteLast = IssueLast + 2;
  localparam int unsigned ReadLast = WindowLast + ReadoutRows - 1;
  localparam int unsigned CopyReuse = 2 * Cfg.slot_cycles;
  localparam int CopyMargin = int'(CopyReuse) - int'(ReadLast) - 1;
  localparam int unsigned LengthWidth = $clog2(NumEta + 1);
  localparam int unsigned TakeWidth = $clog2(Pushes + 1);
  localparam int unsigned PopCountWidth = $clog2(Budget + 1);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned SideCountWidth = $clog2(SideDepth + 1);

  // TYPES
  typedef struct packed {
    logic [Phi3Width-1:0] phi3;
    logic [1:0]           phim;
  } row_addr_t;

  typedef struct packed {
    logic [Eta3Width-1:0] eta3;
    logic [1:0]           etam;
  } col_addr_t;

  typedef struct packed {
    row_addr_t row;
    col_addr_t col;
  } tower_addr_t;

  localparam int unsigned AddrWidth = $bits(tower_addr_t);
  localparam row_addr_t Row71 = '{phi3: Phi3Width'(NumPhi3 - 1), phim: 2'd2};
  localparam row_addr_t RowFirst = '{phi3: Phi3Width'(ReadFirst / 3), phim: 2'(ReadFirst % 3)};
  localparam col_addr_t ColLast = '{
      eta3: Eta3Width'((NumEta - 1) / 3),
      etam: 2'((NumEta - 1) % 3)
  };

  function automatic col_addr_t col_of(int unsigned eta);
    col_of.eta3 = Eta3Width'(eta / 3);
    col_of.etam = 2'(eta % 3);
  endfunction

  function automatic row_addr_t row_next(row_addr_t row);
    row_next = row;
    if (row.phim == 2'd2) begin
      row_next.phim = 2'd0;
      row_next.phi3 = (row.phi3 == Row71.phi3) ? '0 : row.phi3 + 1'b1;
    end else begin
      row_next.phim = row.phim + 2'd1;
    end
  endfunction

  function automatic row_addr_t row_prev(row_addr_t row);
    row_prev = row;
    if (row.phim == 2'd0) begin
      row_prev.phim = 2'd2;
      row_prev.phi3 = (row.phi3 == '0) ? Row71.phi3 : row.phi3 - 1'b1;
    end else begin
      row_prev.phim = row.phim - 2'd1;
    end
  endfunction

  // Neighbour columns beyond the eta edges are marked absent by the caller.
  function automatic col_addr_t col_next(col_addr_t col);
    col_next = col;
    if (col.etam == 2'd2) begin
      col_next.etam = 2'd0;
      col_next.eta3 = col.eta3 + 1'b1;
    end else begin
      col_next.etam = col.etam + 2'd1;
    end
  endfunction

  function automatic col_addr_t col_prev(col_addr_t col);
    col_prev = col;
    if (col.etam == 2'd0) begin
      col_prev.etam = 2'd2;
      col_prev.eta3 = (col.eta3 == '0) ? '0 : col.eta3 - 1'b1;
    end else begin
      col_prev.etam = col.etam - 2'd1;
    end
  endfunction

  // A labelled tower is a candidate if a mask neighbour of the compared row is lower or unlabelled.
  function automatic logic has_lower(cct_label_t [NumEta-1:0] row, int eta, label_id_t id);
    has_lower = 1'b0;
    for (int d = -1; d <= 1; d++) begin
      if (eta + d >= 0 && eta + d < int'(NumEta)) begin
        if (row[eta+d].mask && (!row[eta+d].valid || row[eta+d].id < id)) begin
          has_lower = 1'b1;
        end
      end
    end
  endfunction

  // INPUT REGISTER
  logic     in_valid_q;
  in_row_t  in_row_q;
  cct_tag_t in_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_row_q <= in_row_i;
      in_tag_q <= in_tag_i;
    end
  end

  // WINDOW
  // Window cycle 0 is the cycle in which row 71 leaves the input register.
  logic            start;
  logic            active_q;
  logic      [6:0] cycle_q;
  logic      [6:0] cycle;
  logic            in_window;
  logic            close;
  logic            copy_q;
  cct_tag_t        tag_q;
  row_addr_t       pass_row;
  row_addr_t       pass_row_q;

  assign start     = in_valid_q && in_row_q.first;
  assign cycle     = start ? '0 : cycle_q;
  assign in_window = start || active_q;
  assign close     = active_q && cycle_q == 7'(WindowLast);
  assign pass_row  = start ? Row71 : pass_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cycle_q  <= '0;
      copy_q   <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      cycle_q  <= 7'd1;
    end else if (close) begin
      active_q <= 1'b0;
      copy_q   <= !copy_q;
    end else if (active_q) begin
      cycle_q <= cycle_q + 7'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tag_q <= in_tag_q;
    end
    if (in_valid_q) begin
      pass_row_q <= row_prev(pass_row);
    end
  end

  // CANDIDATES
  // Row r is compared with the sweep output of row r + 1, and row 0 also with row 71.
  cct_label_t [     NumEta-1:0]                  prev_row_q;
  cct_label_t [     NumEta-1:0]                  seam_row_q;
  logic       [     NumEta-1:0]                  cand;
  logic       [     NumEta-1:0][LengthWidth-1:0] cand_sum;  // candidates up to and including eta
  logic       [LengthWidth-1:0]                  cand_count;
  col_addr_t  [     NumEta-1:0]                  cand_list;
  logic                                          pend_valid_q;
  row_addr_t                                     pend_row_q;
  logic       [LengthWidth-1:0]                  pend_length_q;
  col_addr_t  [     NumEta-1:0]                  pend_list_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      prev_row_q <= in_row_q.tower;
    end
    if (start) begin
      seam_row_q <= in_row_q.tower;
    end
  end

  always_comb begin
    for (int e = 0; e < int'(NumEta); e++) begin
      cand[e] = in_valid_q && !start && in_row_q.tower[e].valid &&
          (has_lower(prev_row_q, e, in_row_q.tower[e].id) ||
           (cycle == 7'(NumPhi - 1) && has_lower(seam_row_q, e, in_row_q.tower[e].id)));
    end

    for (int e = 0; e < int'(NumEta); e++) begin
      cand_sum[e] = LengthWidth'(cand[e]);
    end
    for (int step = 1; step < int'(NumEta); step = step * 2) begin
      for (int e = int'(NumEta) - 1; e >= step; e--) begin
        cand_sum[e] = cand_sum[e] + cand_sum[e-step];
      end
    end
    cand_count = cand_sum[NumEta-1];

    for (int j = 0; j < int'(NumEta); j++) begin
      cand_list[j] = '0;
      for (int e = j; e < int'(NumEta); e++) begin
        if (cand[e] && cand_sum[e] == LengthWidth'(j + 1)) begin
          cand_list[j] = cand_list[j] | col_of(e);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= cand_count != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    pend_row_q    <= pass_row;
    pend_length_q <= cand_count;
    pend_list_q   <= cand_list;
  end

  // STAGING
  logic        [TakeWidth-1:0] stage_take;
  logic        [TakeWidth-1:0] stage_count;
  tower_addr_t [   Pushes-1:0] stage_items;
  logic                        stage_drop;
  logic                        stage_busy;

  cct_queue_stage #(
      .Rows        (StageRows),
      .Items       (Pushes),
      .ListLength  (NumEta),
      .KeyWidth    ($bits(row_addr_t)),
      .ElementWidth($bits(col_addr_t)),
      .MaxTotal    ((NumPhi - 1) * NumEta)
  ) u_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (close),
      .row_valid_i (pend_valid_q),
      .row_key_i   (pend_row_q),
      .row_length_i(pend_length_q),
      .row_list_i  (pend_list_q),
      .take_i      (stage_take),
      .item_count_o(stage_count),
      .items_o     (stage_items),
      .drop_o      (stage_drop),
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

  // Every side entry is in row 71, so only its column is kept.
  cct_queue_fifo #(
      .Depth(SideDepth),
      .Width($bits(col_addr_t)),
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
  assign issue_open = in_window && cycle <= 7'(IssueLast) && pops_q < PopCountWidth'(Budget);
  assign side_go = cycle >= 7'(NumPhi) && side_count != '0;
  assign side_rd = issue_open && side_go;
  assign fifo_rd = issue_open && !side_go && fifo_count != '0;
  assign issue = side_rd || fifo_rd;
  assign issue_addr = side_go ? '{row: Row71, col: side_head} : fifo_head;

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
  row_addr_t   [         2:0]                nb_row;  // phi - 1, phi, phi + 1
  col_addr_t   [         2:0]                nb_col;  // eta - 1, eta, eta + 1
  logic        [         2:0]                nb_col_ok;
  logic        [         2:0][Phi3Width-1:0] bank_phi3;
  logic        [         2:0][Eta3Width-1:0] bank_eta3;
  logic        [         2:0]                bank_col_ok;
  logic                                      rx_valid_q;
  logic        [NumBanks-1:0][Phi3Width-1:0] rx_phi3_q;
  logic        [NumBanks-1:0][Eta3Width-1:0] rx_eta3_q;
  logic        [NumBanks-1:0]                rx_col_ok_q;
  logic        [         3:0]                rx_center_q;
  logic        [  Pushes-1:0][          3:0] rx_nb_bank_q;
  tower_addr_t [  Pushes-1:0]                rx_nb_addr_q;

  always_comb begin
    nb_row[0]    = row_prev(issue_addr.row);
    nb_row[1]    = issue_addr.row;
    nb_row[2]    = row_next(issue_addr.row);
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

  // POP READ AND RAISE
  cct_label_t  [NumBanks-1:0]                frame_word;
  cct_label_t  [NumBanks-1:0]                word;
  label_id_t                                 pop_id;
  logic        [NumBanks-1:0]                raise;
  logic        [  Pushes-1:0]                nb_raise;
  logic                                      w_valid_q;
  label_id_t                                 w_id_q;
  logic        [NumBanks-1:0]                w_we_q;
  logic        [NumBanks-1:0][Phi3Width-1:0] w_phi3_q;
  logic        [NumBanks-1:0][Eta3Width-1:0] w_eta3_q;
  logic        [  Pushes-1:0]                w_raise_q;
  tower_addr_t [  Pushes-1:0]                w_nb_q;

  // The pop one cycle ahead writes the frame at the end of this cycle, so its raises are taken
  // from the write stage. Older pops are already in the frame.
  always_comb begin
    for (int b = 0; b < int'(NumBanks); b++) begin
      word[b] = frame_word[b];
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

  // FRAME
  cct_label_t [NumEta-1:0] read_row;
  logic                    read_now;
  logic                    read_copy;
  row_addr_t               read_row_addr;

  cct_queue_frame #(
      .Cfg(Cfg)
  ) u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .copy_i       (copy_q),
      .row_we_i     (in_valid_q),
      .row_phi3_i   (pass_row.phi3),
      .row_phim_i   (pass_row.phim),
      .row_i        (in_row_q.tower),
      .pop_rd_phi3_i(rx_phi3_q),
      .pop_rd_eta3_i(rx_eta3_q),
      .pop_word_o   (frame_word),
      .pop_we_i     (w_we_q),
      .pop_wr_phi3_i(w_phi3_q),
      .pop_wr_eta3_i(w_eta3_q),
      .pop_id_i     (w_id_q),
      .read_copy_i  (read_copy),
      .read_phi3_i  (read_row_addr.phi3),
      .read_phim_i  (read_row_addr.phim),
      .read_row_o   (read_row)
  );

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

    stage_take = (in_window && cycle != 7'(WindowLast)) ? TakeWidth'(Pushes) - pop_count : '0;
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
  logic                                     mark_q;
  logic                                     unconverged;

  always_comb begin
    side_n = '0;
    fifo_n = '0;
    for (int j = 0; j < int'(Pushes); j++) begin
      to_side[j]   = push_valid_q[j] && push_q[j].row == Row71 && cycle <= 7'(SideLast);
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

    unconverged = mark_q || side_drop || fifo_drop || stage_drop || stage_busy ||
        side_count != SideCountWidth'(side_rd) || side_wr_count != '0 ||
        fifo_count != FifoCountWidth'(fifo_rd) || fifo_wr_count != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= 1'b0;
    end else if (close) begin
      mark_q <= 1'b0;
    end else if (side_drop || fifo_drop || stage_drop) begin
      mark_q <= 1'b1;
    end
  end

  // FLAG
  logic             flag_valid_q;
  cct_flag_report_t flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_valid_q <= 1'b0;
    end else begin
      flag_valid_q <= close;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close) begin
      flag_q                   <= '0;
      flag_q.slot              <= tag_q.seq[SlotIndexWidth-1:0];
      flag_q.flags.unconverged <= unconverged;
    end
  end

  assign flag_valid_o = flag_valid_q;
  assign flag_o       = flag_q;

  // READOUT
  // Rows 68 to 71, 0 to 71, 0 to 3 from the copy of the window that has just closed.
  logic            rd_active_q;
  logic      [6:0] rd_index_q;
  row_addr_t       rd_row_q;
  phi_t            rd_phi_q;
  logic            rd_copy_q;
  logic      [6:0] read_index;
  phi_t            read_phi;
  logic            out_valid_q;
  out_row_t        out_row_q;
  cct_tag_t        out_tag_q;

  assign read_now      = close || rd_active_q;
  assign read_copy     = close ? copy_q : rd_copy_q;
  assign read_row_addr = close ? RowFirst : rd_row_q;
  assign read_phi      = close ? phi_t'(ReadFirst) : rd_phi_q;
  assign read_index    = close ? '0 : rd_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_index_q  <= '0;
      rd_row_q    <= '0;
      rd_phi_q    <= '0;
      rd_copy_q   <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= read_now;
      if (read_now) begin
        rd_active_q <= read_index != 7'(ReadoutRows - 1);
        rd_index_q  <= read_index + 7'd1;
        rd_row_q    <= row_next(read_row_addr);
        rd_phi_q    <= (read_phi == phi_t'(NumPhi - 1)) ? '0 : read_phi + 1'b1;
        rd_copy_q   <= read_copy;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_now) begin
      out_row_q       <= '0;
      out_row_q.first <= read_index == '0;
      out_row_q.last  <= read_index == 7'(ReadoutRows - 1);
      out_row_q.phi   <= read_phi;
      out_row_q.index <= read_index;
      out_row_q.tower <= read_row;
    end
    if (close) begin
      out_tag_q <= tag_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_row_o   = out_row_q;
  assign out_tag_o   = out_tag_q;

  // SCHEDULE CHECK
  // Event n's readout must end before event n + 2 writes the same frame copy. Reads run in window
  // cycles 89 to 168 and the copy is next written in cycle 180, which leaves 11 cycles.
  if (ReadLast >= CopyReuse || PopWriteLast >= WindowLast || QueueWindow > Cfg.slot_cycles)
  begin : g_schedule_error
    $fatal(1, "queue readout overlaps the next use of its frame copy (margin %0d)", CopyMargin);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ReadLast < CopyReuse)
    else $fatal(1, "queue readout margin is %0d cycles", CopyMargin);
  end

  // Adjacent mask towers of a converged frame carry the same label.
  function automatic logic fixed_point(logic copy);
    fixed_point = 1'b1;
    for (int phi = 0; phi < int'(NumPhi); phi++) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        cct_label_t here;
        here = u_frame.view[copy][phi][eta];
        for (int d = -1; d <= 1; d++) begin
          cct_label_t there;
          if (eta + d >= 0 && eta + d < int'(NumEta)) begin
            there = u_frame.view[copy][(phi+1)%NumPhi][eta+d];
            if (here.mask && there.mask && {here.valid, here.id} != {there.valid, there.id}) begin
              fixed_point = 1'b0;
            end
          end
        end
        if (eta + 1 < int'(NumEta)) begin
          cct_label_t right;
          right = u_frame.view[copy][phi][eta+1];
          if (here.mask && right.mask && {here.valid, here.id} != {right.valid, right.id}) begin
            fixed_point = 1'b0;
          end
        end
      end
    end
  endfunction

  // Sweep output keeps mask runs uniform and never lies below the row presented before it, which
  // is what makes a converged frame a fixed point. Other input is accepted without that promise.
  function automatic logic row_settled(cct_label_t [NumEta-1:0] row,
                                       cct_label_t [NumEta-1:0] earlier);
    row_settled = 1'b1;
    for (int eta = 0; eta < int'(NumEta); eta++) begin
      if (row[eta].mask) begin
        if (eta + 1 < int'(NumEta) && row[eta+1].mask &&
            {row[eta].valid, row[eta].id} != {row[eta+1].valid, row[eta+1].id}) begin
          row_settled = 1'b0;
        end
        for (int d = -1; d <= 1; d++) begin
          if (eta + d >= 0 && eta + d < int'(NumEta) && earlier[eta+d].valid &&
              (!row[eta].valid || earlier[eta+d].id > row[eta].id)) begin
            row_settled = 1'b0;
          end
        end
      end
    end
  endfunction

  logic settled_q;
  logic read_settled_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      settled_q <= (start || settled_q) && row_settled(in_row_q.tower, start ? '0 : prev_row_q) &&
          (cycle != 7'(NumPhi - 1) || row_settled(in_row_q.tower, seam_row_q));
    end
    if (close) begin
      read_settled_q <= settled_q;
    end
  end

  logic [7:0] head_phi;
  logic       head_ready;

  assign head_phi = 8'(fifo_head.row.phi3) * 8'd3 + 8'(fifo_head.row.phim);
  assign head_ready = cycle >= 7'(NumPhi) ||
      (head_phi != '0 && head_phi != 8'(NumPhi - 1) && head_phi + 8'(cycle) >= 8'(NumPhi + 1));

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count != '0 |-> head_ready)
  else $error("FIFO head needs a row that is not written yet");

  // Input rows
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q)
  else $error("new event before the queue window closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> in_window && cycle < 7'(NumPhi) &&
      in_row_q.phi == phi_t'(NumPhi - 1) - phi_t'(cycle))
  else $error("sweep row out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && cycle_q < 7'(NumPhi) |-> in_valid_q)
  else $error("gap in the sweep rows");

  // Window bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> ##(WindowLast) close)
  else $error("queue window did not close on time");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close |=> !rx_valid_q && !w_valid_q && push_valid_q == '0 && !pend_valid_q)
  else $error("queue work left in flight after the window");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> fifo_count == '0 && side_count == '0 && !stage_busy && !mark_q && pops_q == '0)
  else $error("queue buffers not empty at the window start");

  // Pop budget and issue
  assert property (@(posedge clk_i) disable iff (!rst_ni) pops_q <= PopCountWidth'(Budget))
  else $error("pop budget exceeded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> pops_q < PopCountWidth'(Budget) && cycle <= 7'(IssueLast))
  else $error("pop issued outside the budget or the issue cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_q |-> word[rx_center_q].valid)
  else $error("popped tower has no label");

  assert property (@(posedge clk_i) disable iff (!rst_ni) side_rd |-> cycle >= 7'(NumPhi))
  else $error("side buffer served before row 0 was written");

  // Drops are never silent
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (side_drop || fifo_drop || stage_drop) && !close |=> mark_q)
  else $error("drop without the mark");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (side_drop || fifo_drop || stage_drop) && close |=> flag_o.flags.unconverged)
  else $error("drop in the last cycle not flagged");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_q != '0 |-> in_window)
  else $error("push outside the window");

  // Converged frames
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_valid_o && !flag_o.flags.unconverged && read_settled_q |-> fixed_point(
      rd_copy_q
  ))
  else $error("event reported converged is not a fixed point");

  // Readout
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> !rd_active_q)
  else $error("readout still running at the next window close");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> in_row_q.last == (cycle == 7'(NumPhi - 1)))
  else $error("last flag not on row 0");
`endif

endmodule
