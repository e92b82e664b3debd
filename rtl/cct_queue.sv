// Hybrid propagation after the last sweep on two alternating queue engines, with the readout.
module cct_queue
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned BreakRow = BreakRow4,
    parameter int unsigned Deadline = QueueDeadline,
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
      logic [RowIndexWidth-1:0] index;
      cct_label_t [Cfg.num_eta-1:0] tower;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    // Last sweep, break row first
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
  localparam int unsigned NumEta3 = (NumEta + 2) / 3;
  localparam int unsigned Eta3Width = $clog2(NumEta3);
  localparam int unsigned NumBanks = 9;
  localparam int unsigned Engines = 2;
  localparam int unsigned Copies = 3;
  localparam int unsigned CopyWidth = 2;
  localparam int unsigned LengthWidth = $clog2(NumEta + 1);
  localparam int unsigned RowCountWidth = $clog2(NumPhi);
  localparam cct_queue_row_t RowBreak = queue_row(BreakRow);

  // Window schedule
  localparam int unsigned WindowLast = Deadline - 1;
  localparam int unsigned PopWriteLast = Deadline - 4;
  localparam int unsigned ReadLast = WindowLast + ReadoutRows - 1;
  localparam int unsigned EngineReuse = Engines * Cfg.slot_cycles;
  localparam int unsigned CopyReuse = Copies * Cfg.slot_cycles;
  localparam int CopyMargin = int'(CopyReuse) - int'(ReadLast) - 1;

  typedef struct packed {
    logic [Eta3Width-1:0] eta3;
    logic [1:0]           etam;
  } col_addr_t;

  function automatic col_addr_t col_of(int unsigned eta);
    col_addr_t col;
    col.eta3 = Eta3Width'(eta / 3);
    col.etam = 2'(eta % 3);
    return col;
  endfunction

  // A labelled tower is a candidate if a mask neighbour of the compared row is lower or unlabelled.
  function automatic logic has_lower(cct_label_t [NumEta-1:0] row, int eta, label_id_t id);
    logic lower;
    lower = 1'b0;
    for (int d = -1; d <= 1; d++) begin
      if (eta + d >= 0 && eta + d < int'(NumEta)) begin
        if (row[eta+d].mask && (!row[eta+d].valid || row[eta+d].id < id)) begin
          lower = 1'b1;
        end
      end
    end
    return lower;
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

  // EVENTS
  // Window cycle 0 of an event is the cycle in which its break row leaves the input register.
  // Copies rotate on their own counter because the 16-bit event number does not divide by three.
  logic                               start;
  logic           [    CopyWidth-1:0] copy_q;  // copy of the next event
  logic                               engine_q;  // engine of the next event
  logic           [    CopyWidth-1:0] row_copy_q;
  logic                               row_engine_q;
  logic           [RowCountWidth-1:0] row_count_q;
  cct_queue_row_t                     pass_row_q;
  logic           [    CopyWidth-1:0] row_copy;
  logic                               row_engine;
  logic           [RowCountWidth-1:0] row_count;  // rows presented before this one
  cct_queue_row_t                     pass_row;
  cct_tag_t       [      Engines-1:0] engine_tag_q;

  assign start      = in_valid_q && in_row_q.first;
  assign row_copy   = start ? copy_q : row_copy_q;
  assign row_engine = start ? engine_q : row_engine_q;
  assign row_count  = start ? '0 : row_count_q;
  assign pass_row   = start ? RowBreak : pass_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q       <= '0;
      engine_q     <= 1'b0;
      row_copy_q   <= '0;
      row_engine_q <= 1'b0;
      row_count_q  <= '0;
      pass_row_q   <= '0;
    end else begin
      if (start) begin
        copy_q       <= (copy_q == CopyWidth'(Copies - 1)) ? '0 : copy_q + 1'b1;
        engine_q     <= !engine_q;
        row_copy_q   <= copy_q;
        row_engine_q <= engine_q;
      end
      if (in_valid_q) begin
        row_count_q <= row_count + 1'b1;
        pass_row_q  <= queue_row_prev(pass_row);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int en = 0; en < int'(Engines); en++) begin
      if (start && engine_q == 1'(en)) begin
        engine_tag_q[en] <= in_tag_q;
      end
    end
  end

  // CANDIDATES
  // A row is compared with the row presented before it, and the last row also with the first.
  cct_label_t [NumEta-1:0] prev_row_q;
  cct_label_t [NumEta-1:0] seam_row_q;
  logic [NumEta-1:0] cand;
  logic [NumEta-1:0][LengthWidth-1:0] cand_sum;  // candidates up to and including eta
  logic [LengthWidth-1:0] cand_count;
  col_addr_t [NumEta-1:0] cand_list;
  logic pend_valid_q;
  logic pend_engine_q;
  cct_queue_row_t pend_row_q;
  logic [LengthWidth-1:0] pend_length_q;
  col_addr_t [NumEta-1:0] pend_list_q;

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
           (row_count == RowCountWidth'(NumPhi - 1) &&
            has_lower(seam_row_q, e, in_row_q.tower[e].id)));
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
    pend_engine_q <= row_engine;
    pend_row_q    <= pass_row;
    pend_length_q <= cand_count;
    pend_list_q   <= cand_list;
  end

  // ENGINES
  logic       [Engines-1:0]                                    engine_busy;
  logic       [Engines-1:0]                                    engine_close;
  logic       [Engines-1:0][CopyWidth-1:0]                     engine_copy;
  logic       [Engines-1:0][ NumBanks-1:0][QueuePhi3Width-1:0] pop_rd_phi3;
  logic       [Engines-1:0][ NumBanks-1:0][     Eta3Width-1:0] pop_rd_eta3;
  cct_label_t [Engines-1:0][ NumBanks-1:0]                     pop_word;
  logic       [Engines-1:0][ NumBanks-1:0]                     pop_we;
  logic       [Engines-1:0][ NumBanks-1:0][QueuePhi3Width-1:0] pop_wr_phi3;
  logic       [Engines-1:0][ NumBanks-1:0][     Eta3Width-1:0] pop_wr_eta3;
  label_id_t  [Engines-1:0]                                    pop_id;

  for (genvar en = 0; en < Engines; en++) begin : g_engine
    cct_queue_engine #(
        .Cfg     (Cfg),
        .BreakRow(BreakRow),
        .Deadline(Deadline)
    ) u_engine (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .open_i        (start && engine_q == 1'(en)),
        .open_copy_i   (copy_q),
        .entry_valid_i (pend_valid_q && pend_engine_q == 1'(en)),
        .entry_row_i   (pend_row_q),
        .entry_length_i(pend_length_q),
        .entry_list_i  (pend_list_q),
        .busy_o        (engine_busy[en]),
        .close_o       (engine_close[en]),
        .copy_o        (engine_copy[en]),
        .rd_phi3_o     (pop_rd_phi3[en]),
        .rd_eta3_o     (pop_rd_eta3[en]),
        .rd_word_i     (pop_word[en]),
        .wr_en_o       (pop_we[en]),
        .wr_phi3_o     (pop_wr_phi3[en]),
        .wr_eta3_o     (pop_wr_eta3[en]),
        .wr_id_o       (pop_id[en])
    );
  end

  // FRAME
  logic           [CopyWidth-1:0] read_copy;
  cct_queue_row_t                 read_row;
  cct_label_t     [   NumEta-1:0] read_data;

  cct_queue_frame #(
      .Cfg    (Cfg),
      .Copies (Copies),
      .Engines(Engines)
  ) u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_we_i     (in_valid_q),
      .row_copy_i   (row_copy),
      .row_phi3_i   (pass_row.phi3),
      .row_phim_i   (pass_row.phim),
      .row_i        (in_row_q.tower),
      .engine_busy_i(engine_busy),
      .engine_copy_i(engine_copy),
      .pop_rd_phi3_i(pop_rd_phi3),
      .pop_rd_eta3_i(pop_rd_eta3),
      .pop_word_o   (pop_word),
      .pop_we_i     (pop_we),
      .pop_wr_phi3_i(pop_wr_phi3),
      .pop_wr_eta3_i(pop_wr_eta3),
      .pop_id_i     (pop_id),
      .read_copy_i  (read_copy),
      .read_phi3_i  (read_row.phi3),
      .read_phim_i  (read_row.phim),
      .read_row_o   (read_data)
  );

  // READOUT
  // Starts in the last window cycle. Pop writes end three cycles earlier, so the frame is final.
  logic                     close;
  logic     [CopyWidth-1:0] close_copy;
  cct_tag_t                 close_tag;

  assign close      = |engine_close;
  assign close_copy = engine_close[1] ? engine_copy[1] : engine_copy[0];
  assign close_tag  = engine_close[1] ? engine_tag_q[1] : engine_tag_q[0];

  cct_queue_readout #(
      .Cfg      (Cfg),
      .out_row_t(out_row_t),
      .CopyWidth(CopyWidth)
  ) u_readout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (close),
      .copy_i      (close_copy),
      .tag_i       (close_tag),
      .read_copy_o (read_copy),
      .read_row_o  (read_row),
      .read_data_i (read_data),
      .out_valid_o (out_valid_o),
      .out_row_o   (out_row_o),
      .out_tag_o   (out_tag_o),
      .flag_valid_o(flag_valid_o),
      .flag_o      (flag_o)
  );

  // SCHEDULE CHECK
  // Event n's readout must end before event n + 3 writes the same frame copy, and an engine must
  // close before its next event opens. Reads run in window cycles 179 to 258 and the copy is next
  // written in cycle 270, which leaves 11 cycles.
  if (ReadLast >= CopyReuse || PopWriteLast >= WindowLast || Deadline > EngineReuse ||
      Deadline <= NumPhi + 6 || BreakRow >= NumPhi || ReadoutRows > Cfg.slot_cycles)
  begin : g_schedule_error
    $fatal(1, "queue schedule out of range (deadline %0d, copy margin %0d)", Deadline, CopyMargin);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Events one slot apart
  int unsigned since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= Cfg.slot_cycles;
    end else if (start) begin
      since_start_q <= 1;
    end else if (since_start_q < Cfg.slot_cycles) begin
      since_start_q <= since_start_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> since_start_q >= Cfg.slot_cycles)
  else $error("events closer than %0d cycles at the queue input", Cfg.slot_cycles);

  // Copy and engine rotation
  logic [CopyWidth-1:0] last_copy_q;
  logic                 last_engine_q;
  logic                 seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_copy_q   <= '0;
      last_engine_q <= 1'b0;
      seen_q        <= 1'b0;
    end else if (start) begin
      last_copy_q   <= copy_q;
      last_engine_q <= engine_q;
      seen_q        <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && seen_q |-> copy_q == ((last_copy_q == CopyWidth'(Copies - 1)) ? '0 : last_copy_q + 1'b1)
      && engine_q != last_engine_q)
  else $error("event does not take the next frame copy and the other engine");

  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_q < CopyWidth'(Copies))
  else $error("frame copy counter out of range");

  // Copy and engine ownership
  logic [Copies-1:0] copy_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_live_q <= '0;
    end else begin
      for (int cp = 0; cp < int'(Copies); cp++) begin
        if (start && copy_q == CopyWidth'(cp)) begin
          copy_live_q[cp] <= 1'b1;
        end else if (u_readout.read_now && u_readout.read_index == RowIndexWidth'(ReadoutRows - 1) &&
                     read_copy == CopyWidth'(cp)) begin
          copy_live_q[cp] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !copy_live_q[copy_q])
  else $error("event takes frame copy %0d while an earlier event still holds it", copy_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !engine_busy[engine_q])
  else $error("event opens on queue engine %0d while it is busy", engine_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(engine_close[0] && engine_close[1]))
  else $error("both queue engines close in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_busy[0] && engine_busy[1] |-> engine_copy[0] != engine_copy[1])
  else $error("busy queue engines on one frame copy");

  // Readout after engine close
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_readout.read_now |-> !(engine_busy[0] && engine_copy[0] == read_copy && !engine_close[0]) &&
      !(engine_busy[1] && engine_copy[1] == read_copy && !engine_close[1]) &&
      !(in_valid_q && row_copy == read_copy))
  else $error("readout of a frame copy that is still being written");

  // Input rows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> 32'(in_row_q.phi) == (BreakRow + 2 * NumPhi - 32'(row_count)) % NumPhi)
  else $error("sweep row out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q |-> in_row_q.last == (row_count == RowCountWidth'(NumPhi - 1)))
  else $error("last flag not on the last row of pass 4");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && row_count != RowCountWidth'(NumPhi - 1) |=> in_valid_q)
  else $error("gap in the sweep rows");

  // Flag against the whole copy
  function automatic logic frame_settled(logic [CopyWidth-1:0] copy);
    logic settled;
    settled = 1'b1;
    for (int phi = 0; phi < int'(NumPhi); phi++) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        cct_label_t here;
        here = u_frame.view[copy][phi][eta];
        for (int d = -1; d <= 1; d++) begin
          if (eta + d >= 0 && eta + d < int'(NumEta)) begin
            cct_label_t there;
            there = u_frame.view[copy][(phi+1)%NumPhi][eta+d];
            if (here.mask && there.mask &&
                (here.valid != there.valid || (here.valid && here.id != there.id))) begin
              settled = 1'b0;
            end
          end
        end
        if (eta + 1 < int'(NumEta)) begin
          cct_label_t right;
          right = u_frame.view[copy][phi][eta+1];
          if (here.mask && right.mask &&
              (here.valid != right.valid || (here.valid && here.id != right.id))) begin
            settled = 1'b0;
          end
        end
      end
    end
    return settled;
  endfunction

  logic settled_q;

  always_ff @(posedge clk_i) begin
    if (close) begin
      settled_q <= frame_settled(close_copy);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_valid_o |-> flag_o.flags.unconverged == !settled_q)
  else $error("unconverged flag disagrees with the frame");

  // Release at the deadline
  logic [Deadline-1:0] start_history_q;
  logic                out_seen_q;
  seq_t                out_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_history_q <= '0;
      out_seen_q      <= 1'b0;
      out_seq_q       <= '0;
    end else begin
      start_history_q <= {start_history_q[Deadline-2:0], start};
      if (out_valid_o && out_row_o.first) begin
        out_seen_q <= 1'b1;
        out_seq_q  <= out_tag_o.seq;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && out_row_o.first) == start_history_q[Deadline-1])
  else $error("final labels not released at window cycle %0d", Deadline);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_row_o.first && out_seen_q |-> out_tag_o.seq == out_seq_q + 1'b1)
  else $error("final labels of event %0d follow event %0d", out_tag_o.seq, out_seq_q);
`endif

endmodule
