// Spy arming and the capture of one event's lane words and output frame.
module cct_csr_spy_capture
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned LaneWords = Cfg.num_phi + 2,
    localparam int unsigned LaneAddrWidth = $clog2(LaneWords),
    localparam int unsigned BeatAddrWidth = $clog2(FrameBeats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands
    input logic  arm_i,
    input logic  disarm_i,
    input logic  match_enable_i,
    input bcid_t match_bcid_i,

    // Lanes and ingest view
    input logic     [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input logic     [NumLanes-1:0]                lane_valid_i,
    input logic     [NumLanes-1:0]                lane_accept_i,
    input logic                                   t0_i,
    input cct_tag_t                               t0_tag_i,
    input logic                                   lane_fail_valid_i,
    input logic     [NumLanes-1:0]                lane_fail_i,

    // Output stream and releases
    input logic                             out_tvalid_i,
    input logic                             out_tready_i,
    input logic                             out_tlast_i,
    input logic              [OutWidth-1:0] out_tdata_i,
    input logic                             frame_report_valid_i,
    input cct_frame_report_t                frame_report_i,

    // Status
    output logic                 armed_o,
    output logic                 triggered_o,
    output logic                 in_captured_o,
    output logic                 out_captured_o,
    output logic                 out_dropped_o,
    output seq_t                 event_seq_o,
    output bcid_t                event_bcid_o,
    output logic  [NumLanes-1:0] fail_mask_o,
    output logic  [NumLanes-1:0] header_mask_o,

    // Buffer writes
    output logic [     NumLanes-1:0]                    in_wr_en_o,
    output logic [     NumLanes-1:0][LaneAddrWidth-1:0] in_wr_addr_o,
    output logic [     NumLanes-1:0][    LaneWidth-1:0] in_wr_data_o,
    output logic                                        out_wr_en_o,
    output logic [BeatAddrWidth-1:0]                    out_wr_addr_o,
    output logic [     OutWidth-1:0]                    out_wr_data_o
);

  localparam int unsigned LastWord = LaneWords - 1;
  localparam int unsigned LastBeat = FrameBeats - 1;
  localparam int unsigned InFlightWidth = SlotIndexWidth + 1;  // up to eight frames in flight
  localparam int unsigned SeqLsb = BcidWidth;  // event number in the frame header

  logic command;

  assign command = arm_i || disarm_i;

  // ARMING
  // The T0 stage keeps the arm state and match settings from before the T0 cycle, so an arm
  // accepted at T0 waits for the next slot. SPY_EVENT takes the spy event even when a command
  // meets it, because the event was taken at its T0. A command at T0 or in the stage cycle stops
  // the capture instead.
  logic  armed_q;
  logic  triggered_q;
  logic  match_enable_q;
  bcid_t match_bcid_q;
  logic  t0_q;
  logic  t0_armed_q;
  logic  t0_command_q;
  logic  t0_match_enable_q;
  bcid_t t0_match_bcid_q;
  seq_t  t0_seq_q;
  bcid_t t0_bcid_q;
  logic  t0_resync_q;
  logic  take;
  logic  trigger;
  logic  in_done;
  logic  out_done;
  logic  out_drop;
  logic  finished;

  assign take = t0_q && t0_armed_q && !t0_resync_q &&
      (!t0_match_enable_q || t0_bcid_q == t0_match_bcid_q);
  assign trigger = take && !t0_command_q && !command;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_q              <= 1'b0;
      t0_armed_q        <= 1'b0;
      t0_command_q      <= 1'b0;
      t0_match_enable_q <= 1'b0;
      t0_match_bcid_q   <= '0;
      t0_seq_q          <= '0;
      t0_bcid_q         <= '0;
      t0_resync_q       <= 1'b0;
    end else begin
      t0_q              <= t0_i;
      t0_armed_q        <= armed_q && !triggered_q;
      t0_command_q      <= command;
      t0_match_enable_q <= match_enable_q;
      t0_match_bcid_q   <= match_bcid_q;
      t0_seq_q          <= t0_tag_i.seq;
      t0_bcid_q         <= t0_tag_i.bcid;
      t0_resync_q       <= t0_tag_i.resync;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      triggered_q    <= 1'b0;
      match_enable_q <= 1'b0;
      match_bcid_q   <= '0;
    end else if (arm_i) begin
      armed_q        <= 1'b1;
      triggered_q    <= 1'b0;
      match_enable_q <= match_enable_i;
      match_bcid_q   <= match_bcid_i;
    end else if (disarm_i || finished) begin
      armed_q     <= 1'b0;
      triggered_q <= 1'b0;
    end else if (trigger) begin
      triggered_q <= 1'b1;
    end
  end

  seq_t  event_seq_q;
  bcid_t event_bcid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_seq_q  <= '0;
      event_bcid_q <= '0;
    end else if (take) begin
      event_seq_q  <= t0_seq_q;
      event_bcid_q <= t0_bcid_q;
    end
  end

  // LANE DELAY
  // Two stages line the port words up with the trigger, which comes one cycle after T0 while a
  // header can be accepted at T0-1.
  localparam int unsigned Delay = 2;

  logic [Delay-1:0][NumLanes-1:0][LaneWidth-1:0] delay_data_q;
  logic [Delay-1:0][NumLanes-1:0]                delay_valid_q;
  logic [Delay-1:0][NumLanes-1:0]                delay_accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q  <= '0;
      delay_accept_q <= '0;
    end else begin
      delay_valid_q  <= {delay_valid_q[Delay-2:0], lane_valid_i};
      delay_accept_q <= {delay_accept_q[Delay-2:0], lane_accept_i};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_data_q <= {delay_data_q[Delay-2:0], lane_data_i};
  end

  // INPUT CAPTURE
  logic                                   in_run_q;
  logic                                   in_open;
  logic                                   in_captured_q;
  logic [NumLanes-1:0]                    lane_start;
  logic [NumLanes-1:0]                    lane_ending;
  logic [NumLanes-1:0]                    lane_active_q;
  logic [NumLanes-1:0][LaneAddrWidth-1:0] lane_word_q;
  logic [NumLanes-1:0]                    header_mask_q;
  logic [NumLanes-1:0]                    fail_mask_q;

  assign in_open = (in_run_q && !command) || trigger;
  assign lane_start = in_open ? delay_accept_q[Delay-1] : '0;
  assign in_done = in_run_q && !command && lane_fail_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_run_q      <= 1'b0;
      in_captured_q <= 1'b0;
      lane_active_q <= '0;
      lane_word_q   <= '0;
      header_mask_q <= '0;
      fail_mask_q   <= '0;
    end else begin
      if (command) begin
        in_run_q <= 1'b0;
      end else if (trigger) begin
        in_run_q <= 1'b1;
      end else if (in_done) begin
        in_run_q <= 1'b0;
      end

      if (arm_i) begin
        in_captured_q <= 1'b0;
      end else if (in_done) begin
        in_captured_q <= 1'b1;
      end

      if (trigger) begin
        header_mask_q <= lane_start;
      end else begin
        header_mask_q <= header_mask_q | lane_start;
      end

      if (in_done) begin
        fail_mask_q <= lane_fail_i;
      end

      for (int k = 0; k < NumLanes; k++) begin
        if (command) begin
          lane_active_q[k] <= 1'b0;
        end else if (lane_start[k]) begin
          lane_active_q[k] <= 1'b1;
          lane_word_q[k]   <= LaneAddrWidth'(1);
        end else if (lane_active_q[k]) begin
          lane_word_q[k] <= lane_word_q[k] + 1'b1;
          if (32'(lane_word_q[k]) == LastWord) begin
            lane_active_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_write
    assign lane_ending[k]  = lane_active_q[k] && 32'(lane_word_q[k]) == LastWord;
    assign in_wr_en_o[k]   = lane_start[k] || (lane_active_q[k] && !command);
    assign in_wr_addr_o[k] = lane_start[k] ? '0 : lane_word_q[k];
    assign in_wr_data_o[k] = delay_valid_q[Delay-1][k] ? delay_data_q[Delay-1][k] : '0;
  end

  // RELEASE ORDER
  // Every T0 is answered by one frame report, in order. Counting the reports still owed when the
  // spy event starts finds its report without relying on event numbers. Reports are watched
  // only up to that one, because the spy frame can still wait in the output FIFO when a later
  // frame is dropped.
  logic [InFlightWidth-1:0] in_flight_q;
  logic [InFlightWidth-1:0] ahead_q;
  logic                     report_wait_q;  // spy event's report not yet seen
  logic                     out_wait_q;
  logic                     own_report;
  logic                     out_dropped_q;

  assign own_report = report_wait_q && frame_report_valid_i && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= '0;
      ahead_q       <= '0;
      report_wait_q <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + InFlightWidth'(t0_i) - InFlightWidth'(frame_report_valid_i);
      if (trigger) begin
        // in_flight_q already counts the spy event's own T0
        ahead_q <= in_flight_q - InFlightWidth'(1) - InFlightWidth'(frame_report_valid_i);
      end else if (report_wait_q && frame_report_valid_i && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end

      if (command) begin
        report_wait_q <= 1'b0;
      end else if (trigger) begin
        report_wait_q <= 1'b1;
      end else if (own_report) begin
        report_wait_q <= 1'b0;
      end
    end
  end

  // OUTPUT CAPTURE
  logic                     out_fire;
  logic                     out_first_q;
  logic                     out_start;
  logic                     out_run_q;
  logic [BeatAddrWidth-1:0] out_beat_q;
  logic                     out_captured_q;

  assign out_fire = out_tvalid_i && out_tready_i;
  assign out_start = out_fire && out_first_q && out_wait_q && !command &&
      out_tdata_i[SeqLsb+:SeqWidth] == event_seq_q;
  assign out_done = out_fire && out_run_q && !command && out_tlast_i;
  assign out_drop = own_report && !command && frame_report_i.dropped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_first_q    <= 1'b1;
      out_wait_q     <= 1'b0;
      out_run_q      <= 1'b0;
      out_beat_q     <= '0;
      out_captured_q <= 1'b0;
      out_dropped_q  <= 1'b0;
    end else begin
      if (out_fire) begin
        out_first_q <= out_tlast_i;
      end

      if (command) begin
        out_wait_q <= 1'b0;
      end else if (trigger) begin
        out_wait_q <= 1'b1;
      end else if (out_start || out_drop) begin
        out_wait_q <= 1'b0;
      end

      if (command || out_done) begin
        out_run_q <= 1'b0;
      end else if (out_start) begin
        out_run_q  <= 1'b1;
        out_beat_q <= BeatAddrWidth'(1);
      end else if (out_run_q && out_fire) begin
        out_beat_q <= out_beat_q + 1'b1;
      end

      if (arm_i) begin
        out_captured_q <= 1'b0;
        out_dropped_q  <= 1'b0;
      end else if (out_done) begin
        out_captured_q <= 1'b1;
      end else if (out_drop) begin
        out_dropped_q <= 1'b1;
      end
    end
  end

  assign out_wr_en_o    = out_start || (out_run_q && out_fire && !command);
  assign out_wr_addr_o  = out_start ? '0 : out_beat_q;
  assign out_wr_data_o  = out_tdata_i;

  // COMPLETION
  // The output always ends after the input, so its end completes the capture.
  assign finished       = out_done || out_drop;

  assign armed_o        = armed_q;
  assign triggered_o    = triggered_q;
  assign in_captured_o  = in_captured_q;
  assign out_captured_o = out_captured_q;
  assign out_dropped_o  = out_dropped_q;
  assign event_seq_o    = event_seq_q;
  assign event_bcid_o   = event_bcid_q;
  assign fail_mask_o    = fail_mask_q;
  assign header_mask_o  = header_mask_q;

  // UNUSED BITS
  logic unused_bits;

  assign unused_bits = ^{t0_tag_i.bank, t0_tag_i.settings, frame_report_i.flags,
                        frame_report_i.resync, frame_report_i.clusters, frame_report_i.jets};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) triggered_q |-> armed_q)
  else $error("spy triggered while disarmed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger |-> !triggered_q)
  else $error("spy triggered twice for one arm");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_run_q || report_wait_q || out_wait_q || out_run_q) |-> triggered_q)
  else $error("spy capture running without a spy event");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_start |-> !report_wait_q || own_report)
  else $error("spy frame sent before its release report");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |lane_active_q |-> in_run_q)
  else $error("lane capture outside the spy slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_start & lane_active_q) == '0)
  else $error("second header accepted inside a lane capture");
  assert property (@(posedge clk_i) disable iff (!rst_ni) t0_q |-> !in_run_q)
  else $error("input capture still open at the next slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_done |-> (lane_active_q & ~lane_ending) == '0)
  else $error("lane capture not finished at the lane-failure report");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_run_q |-> !out_wait_q)
  else $error("output capture waiting and running at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_done |-> 32'(out_beat_q) == LastBeat)
  else $error("captured frame is not 40 beats long");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_run_q && out_fire && !out_tlast_i |-> 32'(out_beat_q) < LastBeat)
  else $error("captured frame runs past 40 beats");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= (1 << SlotIndexWidth))
  else $error("more frames in flight than the release order allows");
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |-> in_captured_q && armed_q)
  else $error("output capture ended before the input capture");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_captured_q |-> !out_dropped_q)
  else $error("spy frame both captured and dropped");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_captured_q || out_dropped_q) |->
                   in_captured_q && !armed_q)
  else $error("spy still armed after both captures ended");
`endif

endmodule
