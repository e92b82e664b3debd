// Deskew buffer of one lane with a header accepted right after reset.
module tb_ingest_lane
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgSmall,
    localparam int unsigned CycleWidth = $clog2(Cfg.slot_cycles),
    localparam int unsigned PointerWidth = $clog2(Cfg.skew_max)
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   cycles
);

  localparam int unsigned Delay = Cfg.skew_max;  // header at slot cycle 0
  localparam int unsigned HistoryDepth = 512;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned ShortFrame = 8;
  localparam int unsigned StreamWords = 2 * Cfg.skew_max;  // fills every entry before the reset
  localparam int unsigned TailCycles = Cfg.skew_max + 4;
  localparam int unsigned ExpectedWords = 2 * ShortFrame + StreamWords - Delay - 1;

  // The ingest accepts headers only after a lock, which takes longer than a buffer depth, so
  // this bench drives the lane's slot timer and write pointer itself.
  logic                    rst_n;
  logic [   LaneWidth-1:0] data;
  logic                    valid;
  logic                    start;
  logic                    slot_run;
  logic [  CycleWidth-1:0] slot_cycle;
  logic [PointerWidth-1:0] write_pointer;
  logic [   LaneWidth-1:0] word;

  cct_ingest_lane #(
      .Cfg (Cfg),
      .Lane(0)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .data_i          (data),
      .valid_i         (valid),
      .start_i         (start),
      .slot_run_i      (slot_run),
      .slot_cycle_i    (slot_cycle),
      .write_pointer_i (write_pointer),
      .keep_i          (1'b1),
      .word_o          (word),
      .accept_o        (),
      .check_run_i     (1'b0),
      .check_cycle_i   ('0),
      .slot_bcid_i     ('0),
      .slot_fail_o     (),
      .slot_accepted_o (),
      .slot_skew_o     (),
      .header_o        (),
      .header_bcid_o   (),
      .attempt_open_i  (1'b0),
      .attempt_member_i(1'b0),
      .attempt_window_i(1'b0),
      .attempt_close_i (1'b0),
      .reference_bcid_i('0),
      .attempt_fail_o  (),
      .attempt_done_o  ()
  );

  // REFERENCE
  // A word of an accepted frame sent in cycle m leaves in cycle m + Delay + 1. Every other
  // cycle must read zero.
  int unsigned                 cycle;
  int unsigned                 epoch_start;
  logic                        history_good[HistoryDepth];
  logic        [LaneWidth-1:0] history_data[HistoryDepth];
  int unsigned                 words_seen;

  function automatic logic [LaneWidth-1:0] expected_word(int unsigned now);
    int unsigned sent;
    if (now < epoch_start + Delay + 1) begin
      return '0;
    end
    sent = now - Delay - 1;
    return history_good[sent%HistoryDepth] ? history_data[sent%HistoryDepth] : '0;
  endfunction

  // One cycle of inputs, then the check of word_o in that cycle
  task automatic step(input logic reset, input logic valid_value, input logic start_value,
                      input logic good);
    logic [LaneWidth-1:0] want;
    @(posedge clk);
    #1ps;
    if (reset) begin
      epoch_start = cycle + 1;
    end
    rst_n = !reset;
    valid = valid_value;
    start = start_value;
    data = {8'hA5, 8'(cycle >> 24), 16'(cycle), 32'hC3C3_0000 | 32'(cycle)};
    slot_run = !reset;
    slot_cycle = reset ? '0 : CycleWidth'((cycle - epoch_start) % Cfg.slot_cycles);
    write_pointer = reset ? '0 : PointerWidth'(cycle - epoch_start);
    history_good[cycle%HistoryDepth] = good;
    history_data[cycle%HistoryDepth] = data;

    @(negedge clk);
    if (!reset && cycle >= epoch_start) begin
      want = expected_word(cycle);
      cycles++;
      if (want != '0) begin
        words_seen++;
      end
      if (word !== want) begin
        errors++;
        if (errors <= MaxReports) begin
          $display("lane cycle %0d (%0d after reset): word is %0h, expected %0h", cycle,
                   cycle - epoch_start, word, want);
        end
      end
    end
    cycle++;
  endtask

  task automatic reset_cycles(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      step(1'b1, 1'b0, 1'b0, 1'b0);
    end
  endtask

  // A header in the first cycle after reset, then a frame of the given length
  task automatic frame(int unsigned words);
    step(1'b0, 1'b1, 1'b1, 1'b0);
    for (int unsigned i = 0; i < words; i++) begin
      step(1'b0, 1'b1, 1'b0, 1'b1);
    end
  endtask

  task automatic idle(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      step(1'b0, 1'b0, 1'b0, 1'b0);
    end
  endtask

  // RUN
  // The first frame reads entries that only the power-on state filled. The third follows a
  // reset in the middle of the second, whose valid words are still in the buffer.
  initial begin
    done = 1'b0;
    errors = 0;
    cycles = 0;
    words_seen = 0;
    cycle = 0;
    epoch_start = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    start = 1'b0;
    data = '0;
    slot_run = 1'b0;
    slot_cycle = '0;
    write_pointer = '0;
    for (int unsigned i = 0; i < HistoryDepth; i++) begin
      history_good[i] = 1'b0;
      history_data[i] = '0;
    end

    reset_cycles(4);
    frame(ShortFrame);
    idle(TailCycles);

    reset_cycles(2);
    frame(StreamWords);
    reset_cycles(2);
    frame(ShortFrame);
    idle(TailCycles);

    if (words_seen != ExpectedWords) begin
      $display("lane: %0d frame words checked, expected %0d", words_seen, ExpectedWords);
      errors++;
    end
    $display("lane: %0d cycles checked, %0d errors", cycles, errors);
    done = 1'b1;
  end

endmodule
