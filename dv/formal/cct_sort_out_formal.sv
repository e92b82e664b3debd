// Proof harness of the sort and output unit: release timing, frame order, drops and the stream.
module cct_sort_out_formal
  import cct_pkg::*;
(
    input logic clk_i,

    input logic                                    t0_i,
    input bcid_t                                   bcid_i,
    input logic                                    resync_i,
    input logic                                    clusters_valid_i,
    input cct_cluster_entry_t [      MaxSeeds-1:0] clusters_i,
    input logic               [               6:0] cluster_count_i,
    input logic               [  FullSumWidth-1:0] total_et_i,
    input logic               [  FullSumWidth-1:0] unclustered_et_i,
    input logic               [NumFlagSources-1:0] flag_valid_i,
    input cct_flag_report_t   [NumFlagSources-1:0] flag_i,
    input logic                                    out_tready_i
);

  localparam cct_cfg_t Cfg = CfgSmall;
  localparam int unsigned Entries = 1 << SlotIndexWidth;
  localparam int unsigned FifoDepth = 2 * FrameBeats;

  typedef logic [9:0] age_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // T0 PULSES
  // One slot apart at least, event numbers counting up by one.
  seq_t     seq_q;
  age_t     since_q;
  cct_tag_t t0_tag;

  always_comb begin
    t0_tag        = '0;
    t0_tag.seq    = seq_q;
    t0_tag.bcid   = bcid_i;
    t0_tag.resync = resync_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_q   <= '0;
      since_q <= age_t'(SlotCycles);
    end else if (t0_i) begin
      seq_q   <= seq_q + 1'b1;
      since_q <= age_t'(1);
    end else if (since_q < age_t'(SlotCycles)) begin
      since_q <= since_q + age_t'(1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!t0_i || since_q >= age_t'(SlotCycles));
    end
  end

  // UNIT
  // The cluster beats are cut away in the proof script, so clusters and flags only steer control.
  logic                             out_tvalid;
  logic                             out_tlast;
  logic              [OutWidth-1:0] out_tdata;
  logic                             report_valid;
  cct_frame_report_t                report;
  cct_tag_t                         clusters_tag;

  always_comb begin
    clusters_tag     = '0;
    clusters_tag.seq = seq_q - 1'b1;
  end

  cct_sort_out #(
      .Cfg(Cfg)
  ) u_sort (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .t0_i                (t0_i),
      .t0_tag_i            (t0_tag),
      .clusters_valid_i    (clusters_valid_i),
      .clusters_i          (clusters_i),
      .cluster_count_i     (cluster_count_i),
      .total_et_i          (total_et_i),
      .unclustered_et_i    (unclustered_et_i),
      .clusters_tag_i      (clusters_tag),
      .flag_valid_i        (flag_valid_i),
      .flag_i              (flag_i),
      .out_tdata_o         (out_tdata),
      .out_tvalid_o        (out_tvalid),
      .out_tready_i        (out_tready_i),
      .out_tlast_o         (out_tlast),
      .frame_report_valid_o(report_valid),
      .frame_report_o      (report)
  );

  // REFERENCE
  // Every T0 pulse is kept with its age until its release is due at age L - 1.
  logic [       Entries-1:0] live_q;
  age_t [       Entries-1:0] age_q;
  seq_t [       Entries-1:0] seq_of_q;
  logic [SlotIndexWidth-1:0] head_q;
  logic [SlotIndexWidth-1:0] tail_q;
  logic                      due;
  logic [               6:0] held_q;  // beats pushed and not yet sent
  logic [               5:0] beat_q;  // beat of the frame being pushed, 0 when none
  logic                      dropped_q;
  logic                      header_due_q;
  logic                      released_q;
  seq_t                      header_seq_q;
  logic                      pop;
  logic                      accept;

  assign due    = live_q[head_q] && age_q[head_q] == age_t'(Cfg.latency - 1);
  assign pop    = out_tvalid && out_tready_i;
  assign accept = 32'(held_q) - 32'(pop) <= FifoDepth - FrameBeats;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q       <= '0;
      age_q        <= '0;
      seq_of_q     <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      held_q       <= '0;
      beat_q       <= '0;
      dropped_q    <= 1'b0;
      header_due_q <= 1'b0;
      header_seq_q <= '0;
      released_q   <= 1'b0;
    end else begin
      for (int i = 0; i < int'(Entries); i++) begin
        if (live_q[i]) begin
          age_q[i] <= age_q[i] + age_t'(1);
        end
      end
      if (due) begin
        live_q[head_q] <= 1'b0;
        age_q[head_q]  <= '0;
        head_q         <= head_q + 1'b1;
        dropped_q      <= !accept;
      end
      if (t0_i) begin
        live_q[tail_q]   <= 1'b1;
        age_q[tail_q]    <= age_t'(1);
        seq_of_q[tail_q] <= seq_q;
        tail_q           <= tail_q + 1'b1;
      end
      held_q <= held_q + 7'(u_sort.push) - 7'(pop);
      if (due && accept) begin
        beat_q <= 6'd1;
      end else if (beat_q == 6'(FrameBeats - 1)) begin
        beat_q <= '0;
      end else if (beat_q != '0) begin
        beat_q <= beat_q + 6'd1;
      end
      header_due_q <= due && accept && held_q - 7'(pop) == '0;
      header_seq_q <= seq_of_q[head_q];
      released_q   <= due;
    end
  end

  // PROPERTIES
  logic [SlotIndexWidth-1:0] newest;
  logic [SlotIndexWidth-1:0] next_older;

  assign newest = tail_q - 1'b1;

  always_comb begin
    if (rst_ni) begin
      // Release exactly at T0 + L - 1, in T0 order, with the event's number
      assert (u_sort.release_now == due);
      assert (!due || u_sort.release_entry.seq == seq_of_q[head_q]);

      // A released frame is pushed whole when 40 beats are free, else dropped whole
      assert (!due || u_sort.push == accept);
      if (due && accept) begin
        assert (u_sort.push_data[127:120] == FrameMarker && !u_sort.push_data[OutWidth]);
        assert (u_sort.push_data[27:12] == seq_of_q[head_q]);
        assert (u_sort.push_data[43] == dropped_q);
      end
      if (!due) begin
        assert (u_sort.push == (beat_q != '0));
        assert (!u_sort.push || u_sort.push_data[OutWidth] == (beat_q == 6'(FrameBeats - 1)));
      end
      assert (!u_sort.push || u_sort.u_fifo.level_o < 7'(FifoDepth));

      // With the FIFO empty, the header is the stream's beat at T0 + L
      if (header_due_q) begin
        assert (out_tvalid && out_tdata[127:120] == FrameMarker && out_tdata[27:12] == header_seq_q);
      end

      // A beat held in the FIFO is on the stream
      assert (out_tvalid == (held_q != '0));

      // Counter updates follow every release
      assert (report_valid == released_q);

      // Bookkeeping that the proof by induction relies on
      assert (u_sort.pending_head_q == head_q && u_sort.pending_tail_q == tail_q);
      assert (32'(u_sort.pending_count_q) == 32'($countones(live_q)));
      assert (u_sort.dropped_since_q == dropped_q);
      assert (u_sort.build_active_q == (beat_q != '0));
      assert (beat_q == '0 || u_sort.build_beat_q == 6'(beat_q));
      assert (beat_q < 6'(FrameBeats));
      assert (beat_q == '0 || !live_q[head_q] ||
              32'(age_q[head_q]) + SlotCycles <= Cfg.latency - 1 + 32'(beat_q));
      assert (u_sort.u_fifo.held_q == held_q && held_q <= 7'(FifoDepth));
      assert (u_sort.u_fifo.held_q == u_sort.u_fifo.stored_q + 7'(u_sort.u_fifo.fetch_q) +
              7'(u_sort.u_fifo.skid_valid_q) + 7'(u_sort.u_fifo.out_valid_q));
      assert (!u_sort.u_fifo.fetch_q || !u_sort.u_fifo.skid_valid_q);
      assert (u_sort.u_fifo.stored_q == '0 || u_sort.u_fifo.out_valid_q &&
              u_sort.u_fifo.skid_valid_q != u_sort.u_fifo.fetch_q);
      assert (u_sort.u_fifo.stored_q <= 7'(FifoDepth));
      assert (beat_q == '0 || 32'(held_q) + FrameBeats - 32'(beat_q) <= FifoDepth);
      for (int i = 0; i < int'(Entries); i++) begin
        if (live_q[i]) begin
          assert (age_q[i] != '0 && age_q[i] < age_t'(Cfg.latency));
          assert (u_sort.pending_q[i].due == u_sort.timer_q + age_t'(Cfg.latency - 1) - age_q[i]);
          assert (u_sort.pending_q[i].seq == seq_of_q[i]);
        end else begin
          assert (age_q[i] == '0);
        end
      end
      // Live entries are the ones from head to tail, one slot apart in age
      for (int i = 0; i < int'(Entries); i++) begin
        logic [SlotIndexWidth-1:0] index;
        logic [SlotIndexWidth-1:0] after;
        index = head_q + SlotIndexWidth'(i);
        after = index + 1'b1;
        assert (live_q[index] == (32'(i) < 32'($countones(live_q))));
        if (live_q[index] && live_q[after] && after != head_q) begin
          assert (age_q[index] >= age_q[after] + age_t'(SlotCycles));
          assert (seq_of_q[after] == seq_of_q[index] + 1'b1);
        end
      end
      assert (tail_q == head_q + SlotIndexWidth'($countones(
          live_q
      )) && ($countones(
          live_q
      ) < Entries || live_q == '1));
      if (live_q[newest]) begin
        assert (since_q == ((age_q[newest] < age_t'(SlotCycles)) ? age_q[newest] : age_t'(SlotCycles)));
        assert (seq_of_q[newest] + 1'b1 == seq_q);
      end else begin
        assert (since_q == age_t'(SlotCycles));
      end
    end
  end

endmodule
