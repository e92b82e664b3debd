// One input lane of the ingest: deskew buffer, frame CRC and the per-slot and lock checks.
module cct_ingest_lane
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned Lane = 0,
    localparam int unsigned CycleWidth = $clog2(Cfg.slot_cycles),
    localparam int unsigned SkewWidth = $clog2(Cfg.skew_max + 1),
    localparam int unsigned BufferDepth = Cfg.skew_max,
    localparam int unsigned PointerWidth = $clog2(BufferDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane port
    input logic [LaneWidth-1:0] data_i,
    input logic                 valid_i,
    input logic                 start_i,

    // Deskew, in port cycles
    input  logic                    slot_run_i,
    input  logic [  CycleWidth-1:0] slot_cycle_i,     // 0 at T0-1
    input  logic [PointerWidth-1:0] write_pointer_i,
    input  logic                    keep_i,           // row belongs to a normal frame, lane enabled
    output logic [   LaneWidth-1:0] word_o,
    output logic                    accept_o,         // header accepted for the slot

    // Slot checks, one cycle late
    input  logic                   check_run_i,
    input  logic  [CycleWidth-1:0] check_cycle_i,
    input  bcid_t                  slot_bcid_i,
    output logic                   slot_fail_o,
    output logic                   slot_accepted_o,
    output logic  [ SkewWidth-1:0] slot_skew_o,

    // Lock search, one cycle late
    output logic  header_o,
    output bcid_t header_bcid_o,
    input  logic  attempt_open_i,
    input  logic  attempt_member_i,
    input  logic  attempt_window_i,
    input  logic  attempt_close_i,
    input  bcid_t reference_bcid_i,
    output logic  attempt_fail_o,
    output logic  attempt_done_o
);

  localparam int unsigned NumRows = Cfg.num_phi;
  localparam int unsigned WindowLast = Cfg.skew_max;
  localparam int unsigned TrailerWord = NumRows + 1;
  localparam int unsigned WordWidth = $clog2(TrailerWord + 1);
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned LaneFieldLsb = BcidWidth;
  localparam int unsigned LaneFieldWidth = 4;

  typedef logic [CrcWidth-1:0] crc_t;

  typedef enum logic [1:0] {
    FrameNone,
    FrameRun,
    FrameGood,
    FrameBad
  } frame_state_e;

  // CRC TAPS
  typedef crc_t [CrcWidth-1:0] state_taps_t;
  typedef logic [CrcWidth-1:0][LaneWidth-1:0] data_taps_t;

  function automatic state_taps_t crc_state_taps();
    state_taps_t taps;
    crc_t column;
    taps = '0;
    for (int j = 0; j < CrcWidth; j++) begin
      column = crc32_word(crc_t'(1) << j, '0);
      for (int i = 0; i < CrcWidth; i++) begin
        taps[i][j] = column[i];
      end
    end
    return taps;
  endfunction

  function automatic data_taps_t crc_data_taps();
    data_taps_t taps;
    crc_t column;
    taps = '0;
    for (int j = 0; j < LaneWidth; j++) begin
      column = crc32_word('0, LaneWidth'(1) << j);
      for (int i = 0; i < CrcWidth; i++) begin
        taps[i][j] = column[i];
      end
    end
    return taps;
  endfunction

  localparam state_taps_t StateTaps = crc_state_taps();
  localparam data_taps_t DataTaps = crc_data_taps();

  // ACCEPTANCE
  logic                 header_now;
  logic                 word_now;
  logic                 slot_start;
  logic                 accepted_before;
  logic                 accept;
  logic                 good_now;
  logic                 accepted_q;
  logic                 active_q;
  logic [WordWidth-1:0] rows_q;
  logic [SkewWidth-1:0] delay_q;  // cycles the lane is held back

  assign header_now = valid_i && start_i;
  assign word_now = valid_i && !start_i;
  assign slot_start = slot_run_i && slot_cycle_i == '0;
  assign accepted_before = accepted_q && !slot_start;
  assign accept = slot_run_i && header_now && !accepted_before && 32'(slot_cycle_i) <= WindowLast;
  assign good_now = active_q && word_now && 32'(rows_q) < NumRows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      active_q   <= 1'b0;
      rows_q     <= '0;
      delay_q    <= '0;
    end else if (accept) begin
      accepted_q <= 1'b1;
      active_q   <= 1'b1;
      rows_q     <= '0;
      delay_q    <= SkewWidth'(WindowLast) - SkewWidth'(slot_cycle_i);
    end else begin
      accepted_q <= accepted_before;
      if (good_now && !slot_start) begin
        rows_q <= rows_q + 1'b1;
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  // DESKEW BUFFER
  // A lane at the largest skew has no slack, so its words bypass the buffer.
  logic [LaneWidth-1:0] buffer_data_q[BufferDepth];
  logic [BufferDepth-1:0] buffer_good_q;
  logic [PointerWidth-1:0] read_pointer;
  logic read_good;
  logic [LaneWidth-1:0] read_data;
  logic [LaneWidth-1:0] word_q;

  // The valid bits are reset and the data is not, so a header accepted within a buffer depth
  // of reset reads no stale or unknown word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_good_q <= '0;
    end else begin
      buffer_good_q[write_pointer_i] <= good_now;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_data_q[write_pointer_i] <= data_i;
  end

  assign read_pointer = write_pointer_i - PointerWidth'(delay_q);

  always_comb begin
    if (delay_q == '0) begin
      read_good = good_now;
      read_data = data_i;
    end else begin
      read_good = buffer_good_q[read_pointer];
      read_data = buffer_data_q[read_pointer];
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= (keep_i && accepted_q && read_good) ? read_data : '0;
  end

  assign word_o = word_q;

  // INPUT REGISTER
  logic                 valid_q;
  logic                 start_q;
  logic [LaneWidth-1:0] data_q;
  logic                 header;
  logic                 word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      start_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  assign header = valid_q && start_q;
  assign word = valid_q && !start_q;
  assign header_o = header;
  assign header_bcid_o = data_q[BcidWidth-1:0];

  // FRAME CRC
  logic                 frame_active_q;
  logic [WordWidth-1:0] frame_words_q;
  crc_t                 crc_q;
  crc_t                 crc_base;
  crc_t                 crc_next;
  logic                 trailer;
  logic                 frame_good;
  logic                 frame_bad;

  assign crc_base = header ? CrcInit : crc_q;

  always_comb begin
    for (int i = 0; i < CrcWidth; i++) begin
      crc_next[i] = ^(crc_base & StateTaps[i]) ^ ^(data_q & DataTaps[i]);
    end
  end

  assign trailer = frame_active_q && word && 32'(frame_words_q) == TrailerWord;
  assign frame_good = trailer && data_q[CrcWidth-1:0] == ~crc_q;
  assign frame_bad = frame_active_q && (!word || (trailer && !frame_good));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      frame_words_q  <= '0;
    end else if (header) begin
      frame_active_q <= 1'b1;
      frame_words_q  <= WordWidth'(1);
    end else if (frame_active_q) begin
      if (word && !trailer) begin
        frame_words_q <= frame_words_q + 1'b1;
      end else begin
        frame_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header || (frame_active_q && word && !trailer)) begin
      crc_q <= crc_next;
    end
  end

  // SLOT CHECK
  logic                         check_start;
  logic         [          1:0] slot_headers_q;
  logic         [          1:0] slot_headers_base;
  logic         [          1:0] slot_headers_d;
  logic                         slot_in_window_q;
  logic                         slot_in_window_d;
  logic                         slot_lane_ok_q;
  logic                         slot_lane_ok_d;
  bcid_t                        slot_bcid_q;
  bcid_t                        slot_bcid_d;
  logic         [SkewWidth-1:0] slot_skew_q;
  logic         [SkewWidth-1:0] slot_skew_d;
  frame_state_e                 slot_frame_q;
  frame_state_e                 slot_frame_base;
  frame_state_e                 slot_frame_d;

  assign check_start = check_run_i && check_cycle_i == '0;
  assign slot_headers_base = check_start ? 2'd0 : slot_headers_q;
  assign slot_frame_base = check_start ? FrameNone : slot_frame_q;

  always_comb begin
    slot_headers_d   = slot_headers_base;
    slot_in_window_d = slot_in_window_q;
    slot_lane_ok_d   = slot_lane_ok_q;
    slot_bcid_d      = slot_bcid_q;
    slot_skew_d      = slot_skew_q;
    slot_frame_d     = slot_frame_base;

    if (header && slot_headers_base != 2'd2) begin
      slot_headers_d = slot_headers_base + 1'b1;
    end

    if (header && slot_headers_base == 2'd0) begin
      slot_in_window_d = 32'(check_cycle_i) <= WindowLast;
      slot_lane_ok_d   = 32'(data_q[LaneFieldLsb+:LaneFieldWidth]) == Lane;
      slot_bcid_d      = data_q[BcidWidth-1:0];
      slot_skew_d      = check_cycle_i[SkewWidth-1:0];
      slot_frame_d     = FrameRun;
    end else if (slot_frame_base == FrameRun) begin
      if (frame_good) begin
        slot_frame_d = FrameGood;
      end else if (frame_bad) begin
        slot_frame_d = FrameBad;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_headers_q   <= '0;
      slot_in_window_q <= 1'b0;
      slot_lane_ok_q   <= 1'b0;
      slot_bcid_q      <= '0;
      slot_skew_q      <= '0;
      slot_frame_q     <= FrameNone;
    end else if (check_run_i) begin
      slot_headers_q   <= slot_headers_d;
      slot_in_window_q <= slot_in_window_d;
      slot_lane_ok_q   <= slot_lane_ok_d;
      slot_bcid_q      <= slot_bcid_d;
      slot_skew_q      <= slot_skew_d;
      slot_frame_q     <= slot_frame_d;
    end
  end

  // Valid in the last cycle of the slot's period.
  assign slot_fail_o = !(slot_headers_d == 2'd1 && slot_in_window_d && slot_lane_ok_d &&
                         slot_bcid_d == slot_bcid_i && slot_frame_d == FrameGood);
  assign slot_accepted_o = slot_headers_d != 2'd0 && slot_in_window_d;
  assign slot_skew_o = slot_skew_d;
  assign accept_o = accept;

  // LOCK ATTEMPT
  logic               member_q;
  logic               member_base;
  logic         [1:0] attempt_headers_q;
  logic         [1:0] attempt_headers_base;
  logic         [1:0] attempt_headers_d;
  frame_state_e       attempt_frame_q;
  frame_state_e       attempt_frame_base;
  frame_state_e       attempt_frame_d;
  logic               window_header;
  logic               first_header;
  logic               header_mismatch;

  assign member_base = attempt_open_i ? attempt_member_i : member_q;
  assign attempt_headers_base = attempt_open_i ? 2'd0 : attempt_headers_q;
  assign attempt_frame_base = attempt_open_i ? FrameNone : attempt_frame_q;
  assign window_header = member_base && header && attempt_window_i;
  assign first_header = window_header && attempt_headers_base == 2'd0;
  assign header_mismatch = 32'(data_q[LaneFieldLsb+:LaneFieldWidth]) != Lane ||
      data_q[BcidWidth-1:0] != reference_bcid_i;

  always_comb begin
    attempt_headers_d = attempt_headers_base;
    attempt_frame_d   = attempt_frame_base;

    if (window_header && attempt_headers_base != 2'd2) begin
      attempt_headers_d = attempt_headers_base + 1'b1;
    end

    if (first_header) begin
      attempt_frame_d = FrameRun;
    end else if (attempt_frame_base == FrameRun) begin
      if (frame_good) begin
        attempt_frame_d = FrameGood;
      end else if (frame_bad) begin
        attempt_frame_d = FrameBad;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q          <= 1'b0;
      attempt_headers_q <= '0;
      attempt_frame_q   <= FrameNone;
    end else begin
      member_q          <= member_base;
      attempt_headers_q <= attempt_headers_d;
      attempt_frame_q   <= attempt_frame_d;
    end
  end

  assign attempt_fail_o = member_base &&
      ((window_header && attempt_headers_base != 2'd0) ||
       (first_header && header_mismatch) ||
       (attempt_frame_base == FrameRun && frame_bad) ||
       (attempt_close_i && attempt_headers_d == 2'd0));
  assign attempt_done_o = !member_base || attempt_frame_d == FrameGood;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (BufferDepth == (1 << PointerWidth))
    else $fatal(1, "deskew depth must be a power of two");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rows_q) <= NumRows)
  else $error("row count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(delay_q) <= WindowLast)
  else $error("deskew delay out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_active_q |-> frame_words_q != '0 && 32'(frame_words_q) <= TrailerWord)
  else $error("frame word count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> accepted_q)
  else $error("deskew active without an accepted header");
`endif

endmodule
