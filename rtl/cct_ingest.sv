// Lane ingest: event timer, lock search, deskewed row stream and lane-failure reports.
module cct_ingest
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_raw_tower_t [Cfg.num_eta-1:0] tower;
    },
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned NumEta = Cfg.num_eta,
    localparam int unsigned CycleWidth = $clog2(Cfg.slot_cycles),
    localparam int unsigned SkewWidth = $clog2(Cfg.skew_max + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lanes
    input logic [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input logic [NumLanes-1:0]                lane_valid_i,
    input logic [NumLanes-1:0]                lane_start_i,

    // Registers
    input  logic          [  NumLanes-1:0]                lane_enable_i,
    input  logic                                          resync_i,
    input  cct_settings_t                                 settings_active_i,
    input  cct_settings_t                                 settings_shadow_i,
    input  logic                                          commit_pending_i,
    input  logic                                          bank_i,
    output logic                                          commit_apply_o,
    output logic                                          locked_o,
    output logic                                          ever_locked_o,
    output logic                                          resync_active_o,
    output logic          [CycleWidth-1:0]                phase_o,
    output logic          [  NumLanes-1:0][SkewWidth-1:0] lane_skew_o,
    output logic          [  NumLanes-1:0]                lane_err_o,
    output logic          [  NumLanes-1:0]                lane_accept_o,

    // Event start
    output logic     t0_o,
    output cct_tag_t t0_tag_o,

    // Aligned rows
    output logic     row_valid_o,
    output row_t     row_o,
    output cct_tag_t row_tag_o,

    // Lane failures
    output logic                            lane_fail_valid_o,
    output logic             [NumLanes-1:0] lane_fail_o,
    output logic                            flag_valid_o,
    output cct_flag_report_t                flag_o
);

  localparam int unsigned Period = Cfg.slot_cycles;
  localparam int unsigned LastCycle = Period - 1;
  localparam int unsigned WindowLast = Cfg.skew_max;
  localparam int unsigned NumRows = Cfg.num_phi;
  localparam int unsigned RowStart = Cfg.skew_max + 1;  // first row, cycles after T0
  localparam int unsigned QuietCycles = 32;
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);
  localparam int unsigned AttemptWidth = $clog2(WindowLast + 2);
  localparam int unsigned PointerWidth = $clog2(Cfg.skew_max);
  localparam int unsigned TowerWidth = $bits(cct_raw_tower_t);
  localparam logic [CycleWidth-1:0] Cycle0 = '0;
  localparam logic [CycleWidth-1:0] Cycle1 = CycleWidth'(1);
  localparam logic [CycleWidth-1:0] CycleLast = CycleWidth'(LastCycle);
  localparam logic [CycleWidth-1:0] EmitIdle = '1;
  localparam logic [CycleWidth-1:0] RowFirstEmit = CycleWidth'(RowStart - 1);
  localparam logic [CycleWidth-1:0] RowLastEmit = CycleWidth'(RowStart + NumRows - 2);

  typedef enum logic [1:0] {
    LockSearch,
    LockAttempt,
    Locked
  } lock_state_e;

  function automatic bcid_t bcid_advance(bcid_t bcid, bcid_t step, bcid_t orbit);
    logic [BcidWidth:0] sum;
    sum = {1'b0, bcid} + {1'b0, step};
    if (sum >= {1'b0, orbit}) begin
      sum = sum - {1'b0, orbit};
    end
    return sum[BcidWidth-1:0];
  endfunction

  // LANES
  logic  [    NumLanes-1:0]                lane_header;
  bcid_t [    NumLanes-1:0]                lane_header_bcid;
  logic  [    NumLanes-1:0]                lane_attempt_fail;
  logic  [    NumLanes-1:0]                lane_attempt_done;
  logic  [    NumLanes-1:0]                lane_slot_fail;
  logic  [    NumLanes-1:0]                lane_slot_accepted;
  logic  [    NumLanes-1:0][SkewWidth-1:0] lane_slot_skew;
  logic  [    NumLanes-1:0][LaneWidth-1:0] lane_word;
  logic  [    NumLanes-1:0]                lane_keep;

  logic                                    slot_run_q;
  logic  [  CycleWidth-1:0]                slot_cycle_q;
  logic                                    check_run_q;
  logic  [  CycleWidth-1:0]                check_cycle_q;
  logic  [PointerWidth-1:0]                write_pointer_q;
  bcid_t                                   bcid_q;
  logic                                    attempt_open;
  logic                                    attempt_window;
  logic                                    attempt_close;
  logic  [    NumLanes-1:0]                enable_q;
  bcid_t                                   reference_bcid;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    cct_ingest_lane #(
        .Cfg (Cfg),
        .Lane(k)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .data_i          (lane_data_i[k]),
        .valid_i         (lane_valid_i[k]),
        .start_i         (lane_start_i[k]),
        .slot_run_i      (slot_run_q),
        .slot_cycle_i    (slot_cycle_q),
        .write_pointer_i (write_pointer_q),
        .keep_i          (lane_keep[k]),
        .word_o          (lane_word[k]),
        .check_run_i     (check_run_q),
        .check_cycle_i   (check_cycle_q),
        .slot_bcid_i     (bcid_q),
        .slot_fail_o     (lane_slot_fail[k]),
        .slot_accepted_o (lane_slot_accepted[k]),
        .slot_skew_o     (lane_slot_skew[k]),
        .accept_o        (lane_accept_o[k]),
        .header_o        (lane_header[k]),
        .header_bcid_o   (lane_header_bcid[k]),
        .attempt_open_i  (attempt_open),
        .attempt_member_i(enable_q[k]),
        .attempt_window_i(attempt_window),
        .attempt_close_i (attempt_close),
        .reference_bcid_i(reference_bcid),
        .attempt_fail_o  (lane_attempt_fail[k]),
        .attempt_done_o  (lane_attempt_done[k])
    );
  end

  // INPUT STAGE
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      enable_q <= '0;
    end else begin
      live_q   <= 1'b1;
      enable_q <= lane_enable_i;
    end
  end

  // QUIET COUNT
  logic                  header_seen;
  logic [QuietWidth-1:0] quiet_q;

  assign header_seen = live_q && |(lane_header & enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!live_q || header_seen) begin
      quiet_q <= '0;
    end else if (32'(quiet_q) < QuietCycles) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // LOCK SEARCH
  lock_state_e                    lock_state_q;
  logic                           resync_now;
  lock_state_e                    lock_state_d;
  logic        [AttemptWidth-1:0] attempt_cycle_q;
  logic                           attempt_active;
  logic                           attempt_fail;
  logic                           verdict_ok;
  bcid_t                          open_bcid;
  bcid_t                          lock_bcid_q;

  assign attempt_open = (lock_state_q == LockSearch || resync_now) &&
      32'(quiet_q) == QuietCycles && header_seen;
  assign attempt_active = lock_state_q == LockAttempt;
  assign attempt_window = attempt_open || (attempt_active && 32'(attempt_cycle_q) <= WindowLast);
  assign attempt_close = attempt_active && 32'(attempt_cycle_q) == WindowLast;
  assign attempt_fail = (attempt_open || attempt_active) && |lane_attempt_fail;
  assign verdict_ok = attempt_active && 32'(attempt_cycle_q) > WindowLast &&
      &lane_attempt_done && !attempt_fail;

  // Reference crossing ID
  always_comb begin
    open_bcid = '0;
    for (int k = NumLanes - 1; k >= 0; k--) begin
      if (lane_header[k] && enable_q[k]) begin
        open_bcid = lane_header_bcid[k];
      end
    end
  end

  assign reference_bcid = attempt_open ? open_bcid : lock_bcid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_cycle_q <= '0;
      lock_bcid_q     <= '0;
    end else if (attempt_open) begin
      attempt_cycle_q <= AttemptWidth'(1);
      lock_bcid_q     <= open_bcid;
    end else if (attempt_active && 32'(attempt_cycle_q) <= WindowLast) begin
      attempt_cycle_q <= attempt_cycle_q + 1'b1;
    end
  end

  // TIMERS
  // The newest timer starts at each window opening. The frame timer produces the T0s and
  // follows it from the takeover, so during a resync it is still the old one.
  logic                  timer_run_q;
  logic [CycleWidth-1:0] timer_cycle_q;
  logic                  timer_run_d;
  logic [CycleWidth-1:0] timer_cycle_d;
  logic                  frame_run_q;
  logic [CycleWidth-1:0] frame_cycle_q;
  logic [CycleWidth-1:0] since_t0_q;
  logic                  takeover_pending_q;
  logic                  takeover_skip_q;
  logic                  takeover_t0_q;
  logic                  takeover_due;
  logic                  takeover_now;
  logic                  resync_active_q;
  logic                  resync_hold_q;
  logic                  resync_request;
  logic                  resync_take;
  logic                  ever_locked_q;
  logic                  t0;

  // The opening is seen one cycle after its header, which is cycle 0 of the new timer.
  always_comb begin
    timer_run_d   = timer_run_q;
    timer_cycle_d = timer_cycle_q;
    if (attempt_open) begin
      timer_run_d   = 1'b1;
      timer_cycle_d = CycleWidth'(2);
    end else if (timer_run_q) begin
      timer_cycle_d = (timer_cycle_q == CycleLast) ? Cycle0 : timer_cycle_q + 1'b1;
    end
  end

  assign takeover_due = timer_run_q && timer_cycle_q == Cycle0 &&
      (takeover_pending_q || verdict_ok);
  assign takeover_now = takeover_due && !t0 && 32'(since_t0_q) >= LastCycle;

  assign resync_request = resync_i || resync_hold_q;
  assign resync_take = lock_state_q == Locked && resync_request &&
      (!takeover_pending_q || takeover_now);

  // The command arrives a cycle after its write was accepted, but its search starts in the write
  // cycle. A request taken at once therefore lets the header of the write cycle open a window and
  // makes a T0 in this cycle a resync slot. A request held for a takeover starts on time.
  assign resync_now = resync_i && lock_state_q == Locked && !takeover_pending_q;

  always_comb begin
    lock_state_d = lock_state_q;
    unique case (lock_state_q)
      LockSearch: begin
        if (attempt_open && !attempt_fail) begin
          lock_state_d = LockAttempt;
        end
      end
      LockAttempt: begin
        if (attempt_fail) begin
          lock_state_d = LockSearch;
        end else if (verdict_ok) begin
          lock_state_d = Locked;
        end
      end
      Locked: begin
        if (attempt_open && !attempt_fail) begin
          lock_state_d = LockAttempt;
        end else if (resync_take) begin
          lock_state_d = LockSearch;
        end
      end
      default: lock_state_d = LockSearch;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_state_q       <= LockSearch;
      timer_run_q        <= 1'b0;
      timer_cycle_q      <= '0;
      frame_run_q        <= 1'b0;
      frame_cycle_q      <= '0;
      since_t0_q         <= '1;
      takeover_pending_q <= 1'b0;
      takeover_skip_q    <= 1'b0;
      takeover_t0_q      <= 1'b0;
      resync_active_q    <= 1'b0;
      resync_hold_q      <= 1'b0;
      ever_locked_q      <= 1'b0;
    end else begin
      lock_state_q  <= lock_state_d;
      timer_run_q   <= timer_run_d;
      timer_cycle_q <= timer_cycle_d;

      if (takeover_now) begin
        frame_run_q   <= 1'b1;
        frame_cycle_q <= Cycle1;
      end else if (frame_run_q) begin
        frame_cycle_q <= (frame_cycle_q == CycleLast) ? Cycle0 : frame_cycle_q + 1'b1;
        if (verdict_ok) begin
          frame_run_q <= 1'b0;
        end
      end

      if (t0) begin
        since_t0_q <= CycleWidth'(1);
      end else if (since_t0_q != '1) begin
        since_t0_q <= since_t0_q + 1'b1;
      end

      takeover_pending_q <= (takeover_pending_q || verdict_ok) && !takeover_now;
      takeover_t0_q <= takeover_now;
      if (takeover_t0_q) begin
        takeover_skip_q <= 1'b0;
      end else if (takeover_due && !takeover_now) begin
        takeover_skip_q <= 1'b1;
      end

      if (takeover_now) begin
        resync_active_q <= resync_take;
      end else if (resync_take) begin
        resync_active_q <= 1'b1;
      end
      resync_hold_q <= lock_state_q == Locked && takeover_pending_q && !takeover_now &&
          resync_request;
      ever_locked_q <= ever_locked_q || verdict_ok;
    end
  end

  // CHECK SLOT
  // Slot checks adopt the newest timer only at a slot boundary, so a frame already under
  // way on the old timer is still checked when a window opens during a resync. A window is
  // seen opening a cycle after its header. If that header came in a boundary cycle, the
  // boundary took the old timer, so the new one is adopted a cycle late.
  logic slot_boundary;
  logic open_after_boundary;

  assign slot_boundary = !slot_run_q || slot_cycle_q == CycleLast;
  assign open_after_boundary = attempt_open && check_run_q && check_cycle_q == CycleLast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_run_q      <= 1'b0;
      slot_cycle_q    <= '0;
      check_run_q     <= 1'b0;
      check_cycle_q   <= '0;
      write_pointer_q <= '0;
    end else begin
      if (slot_boundary || open_after_boundary) begin
        slot_run_q   <= timer_run_d;
        slot_cycle_q <= timer_cycle_d;
      end else begin
        slot_cycle_q <= slot_cycle_q + 1'b1;
      end
      check_run_q     <= slot_run_q;
      check_cycle_q   <= slot_cycle_q;
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  // EVENT TAG
  cct_settings_t settings_now;
  bcid_t         bcid_first_active_q;
  bcid_t         bcid_first_shadow_q;
  bcid_t         bcid_first;
  bcid_t         bcid_base;
  cct_tag_t      t0_tag;
  seq_t          seq_q;

  assign t0 = frame_run_q && frame_cycle_q == Cycle1;
  assign settings_now = commit_pending_i ? settings_shadow_i : settings_active_i;

  // A takeover after a skipped period applies the step twice. The first step is taken a cycle
  // early to shorten the path from commit_pending_i. This is exact because a skip happens only
  // after an earlier lock, when the active set changes only well after an applied commit and the
  // shadow set is frozen while a commit is pending.
  always_ff @(posedge clk_i) begin
    bcid_first_active_q <= bcid_advance(
        lock_bcid_q, settings_active_i.bcid_step, settings_active_i.orbit_len
    );
    bcid_first_shadow_q <= bcid_advance(
        lock_bcid_q, settings_shadow_i.bcid_step, settings_shadow_i.orbit_len
    );
  end

  always_comb begin
    bcid_first = commit_pending_i ? bcid_first_shadow_q : bcid_first_active_q;
    if (!takeover_t0_q) begin
      bcid_base = bcid_q;
    end else if (takeover_skip_q) begin
      bcid_base = bcid_first;
    end else begin
      bcid_base = lock_bcid_q;
    end

    t0_tag.seq      = seq_q;
    t0_tag.bcid     = bcid_advance(bcid_base, settings_now.bcid_step, settings_now.orbit_len);
    t0_tag.resync   = resync_active_q || resync_now;
    t0_tag.bank     = bank_i ^ commit_pending_i;
    t0_tag.settings = settings_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q  <= '0;
      bcid_q <= '0;
    end else if (t0) begin
      seq_q  <= seq_q + 1'b1;
      bcid_q <= t0_tag.bcid;
    end
  end

  assign t0_o = t0;
  assign t0_tag_o = t0_tag;
  assign commit_apply_o = t0 && commit_pending_i;

  // FRAME EMISSION
  logic     [    CycleWidth-1:0] emit_cycle_q;  // cycles since the frame's T0
  logic                          frame_resync_q;
  logic     [      NumLanes-1:0] frame_enable_q;
  logic     [SlotIndexWidth-1:0] frame_slot_q;
  cct_tag_t                      row_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_cycle_q   <= EmitIdle;
      frame_resync_q <= 1'b0;
      frame_enable_q <= '0;
      frame_slot_q   <= '0;
    end else if (t0) begin
      emit_cycle_q   <= CycleWidth'(1);
      frame_resync_q <= t0_tag.resync;
      frame_enable_q <= lane_enable_i;
      frame_slot_q   <= seq_q[SlotIndexWidth-1:0];
    end else if (emit_cycle_q != EmitIdle) begin
      emit_cycle_q <= emit_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0) begin
      row_tag_q <= t0_tag;
    end
  end

  // ROWS
  logic row_emit;
  logic row_valid_q;
  logic row_first_q;
  logic row_last_q;
  phi_t row_phi_q;

  assign row_emit  = emit_cycle_q >= RowFirstEmit && emit_cycle_q <= RowLastEmit;
  assign lane_keep = frame_resync_q ? '0 : frame_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_last_q  <= 1'b0;
      row_phi_q   <= '0;
    end else begin
      row_valid_q <= row_emit;
      row_first_q <= emit_cycle_q == RowFirstEmit;
      row_last_q  <= emit_cycle_q == RowLastEmit;
      row_phi_q   <= PhiWidth'(emit_cycle_q - RowFirstEmit);
    end
  end

  always_comb begin
    row_o = '0;
    row_o.first = row_first_q;
    row_o.last = row_last_q;
    row_o.phi = row_phi_q;
    for (int k = 0; k < NumLanes; k++) begin
      for (int j = 0; j < TowersPerLane; j++) begin
        row_o.tower[TowersPerLane*k+j] = cct_raw_tower_t'(lane_word[k][TowerWidth*j+:TowerWidth]);
      end
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_tag_o   = row_tag_q;

  // LANE FAILURES
  // The last header of a slot's period is checked at T0+89, so the report leaves at T0+90.
  logic                                           report_due;
  logic             [NumLanes-1:0]                fail_mask;
  logic                                           fail_valid_q;
  logic             [NumLanes-1:0]                fail_q;
  logic             [NumLanes-1:0]                lane_err_q;
  cct_flag_report_t                               flag_q;
  logic             [NumLanes-1:0][SkewWidth-1:0] lane_skew_q;

  assign report_due = emit_cycle_q == CycleLast;
  assign fail_mask  = frame_resync_q ? '0 : (lane_slot_fail | ~frame_enable_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      fail_q       <= '0;
      lane_err_q   <= '0;
      flag_q       <= '0;
      lane_skew_q  <= '0;
    end else begin
      fail_valid_q <= report_due;
      lane_err_q   <= report_due ? fail_mask & frame_enable_q : '0;
      if (report_due) begin
        fail_q                 <= fail_mask;
        flag_q                 <= '0;
        flag_q.slot            <= frame_slot_q;
        flag_q.flags.lane_fail <= lane_mask_t'(fail_mask);
        for (int k = 0; k < NumLanes; k++) begin
          if (!frame_resync_q && lane_slot_accepted[k]) begin
            lane_skew_q[k] <= lane_slot_skew[k];
          end
        end
      end
    end
  end

  assign lane_fail_valid_o = fail_valid_q;
  assign lane_fail_o = fail_q;
  assign flag_valid_o = fail_valid_q;
  assign flag_o = flag_q;
  assign lane_err_o = lane_err_q;
  assign lane_skew_o = lane_skew_q;

  // STATUS
  logic [CycleWidth-1:0] phase_cycle;

  assign phase_cycle = frame_run_q ? frame_cycle_q : timer_cycle_q;
  assign phase_o = !(frame_run_q || timer_run_q) ? Cycle0 :
      (phase_cycle == Cycle0) ? CycleLast : phase_cycle - 1'b1;
  assign locked_o = lock_state_q == Locked && !resync_now;
  assign ever_locked_o = ever_locked_q;
  assign resync_active_o = resync_active_q || resync_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg) && NumEta == TowersPerLane * NumLanes)
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) t0 |=> !t0 [* LastCycle])
  else $error("two T0s closer than one period");
  assert property (@(posedge clk_i) disable iff (!rst_ni) t0 |-> ##Period lane_fail_valid_o)
  else $error("lane-failure report not at T0+90");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0 |-> ##RowStart row_valid_o && row_o.first && row_o.phi == '0)
  else $error("first row not at T0+17");
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_o |-> t0)
  else $error("commit applied outside a T0");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_due && !frame_resync_q |-> check_run_q && check_cycle_q == CycleLast)
  else $error("slot checks out of step with the frame timer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_emit && !frame_resync_q |-> slot_run_q && slot_cycle_q == emit_cycle_q + 1'b1)
  else $error("deskew out of step with the frame timer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0 && !t0_tag.resync |-> check_run_q && check_cycle_q == Cycle0)
  else $error("slot period of a normal frame not started at T0-1");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_open |-> !(takeover_pending_q || verdict_ok))
  else $error("lock window opened while a takeover is due");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0 |-> ##(RowStart + NumRows - 1) row_valid_o && row_o.last && 32'(row_o.phi) == NumRows - 1)
  else $error("last row not at T0+88");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_state_q inside {LockSearch, LockAttempt, Locked})
  else $error("illegal lock state");
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_o |-> ever_locked_o)
  else $error("locked but never locked");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resync_now |-> resync_take && !takeover_now)
  else $error("resync taken at once during a takeover");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      attempt_open |-> lock_state_q != LockAttempt)
  else $error("lock window opened during an attempt");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_cycle_q <= CycleLast && timer_cycle_q <= CycleLast && slot_cycle_q <= CycleLast)
  else $error("timer cycle out of range");

  // Event order
  // Each T0 carries the next event number and tags the rows it starts. The number is compared
  // with the previous T0's, not with a count from reset, so that a start value deposited before
  // the first lock is allowed.
  localparam int unsigned OrderAgeWidth = $clog2(RowStart + 2);
  localparam logic [OrderAgeWidth-1:0] OrderIdle = '1;

  logic     [OrderAgeWidth-1:0] order_age_q;  // cycles since the last T0, saturating
  logic                         order_seen_q;
  cct_tag_t                     order_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_age_q  <= OrderIdle;
      order_seen_q <= 1'b0;
    end else if (t0) begin
      order_age_q  <= OrderAgeWidth'(1);
      order_seen_q <= 1'b1;
    end else if (order_age_q != OrderIdle) begin
      order_age_q <= order_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0) begin
      order_tag_q <= t0_tag_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0 && order_seen_q |-> t0_tag_o.seq == order_tag_q.seq + 1'b1)
  else $error("T0 with event number %0d after event %0d", t0_tag_o.seq, order_tag_q.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (row_valid_o && row_o.first) == (32'(order_age_q) == RowStart))
  else $error("first aligned row not %0d cycles after its T0", RowStart);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_o && row_o.first |-> row_tag_o == order_tag_q)
  else $error("aligned rows of event %0d carry another event's tag", row_tag_o.seq);
`endif

endmodule
