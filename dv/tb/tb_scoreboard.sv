module tb_scoreboard
  import tb_pkg::*;
#(
    parameter longint Latency = 630,
    parameter longint SlotCycles = 90,
    parameter string BuildName = "large"
) (
    input logic           clk,
    input longint         cycle,
    input logic           check_enable,
    input logic           in_reset,
    input logic   [127:0] tdata,
    input logic           tvalid,
    input logic           tready
);

  localparam longint StallLimit = 10 * SlotCycles;  // ready cycles without a beat while one is due

  // EXPECTED FRAMES
  longint expect_t0[$];
  bit expect_exact[$];
  int expect_cut[$];  // beats sent before a reset cuts the frame, 0 for a whole frame
  int expect_line[$];
  logic [127:0] expect_beat[$];
  string expect_path;

  // PROGRESS
  int frame = 0;  // frame being received or next due
  int beat = 0;
  longint first_beat_cycle;
  longint stall_cycles = 0;
  bit have_previous = 1'b0;
  logic [15:0] previous_event;
  logic [11:0] previous_bcid;
  longint repeated_frames = 0;
  longint sequence_breaks = 0;
  longint frames_cut = 0;

  // MEASUREMENTS
  longint exact_frames = 0;
  longint exact_latency_min = 0;
  longint exact_latency_max = 0;
  longint other_frames = 0;
  longint other_latency_min = 0;
  longint other_latency_max = 0;
  longint gap_count = 0;
  longint gap_min = 0;
  longint gap_max = 0;
  longint first_frame_cycle = -1;
  longint last_frame_cycle = -1;
  longint previous_exact_cycle = -1;

  // LOADING
  initial begin
    int fd;
    int line_number;
    bit have_latency;
    bit latency_line;
    bit frame_line;
    bit beat_line;
    string line;
    string tokens[$];
    longint value;
    longint exact;
    longint cut_beats;
    logic [127:0] beat_value;

    if (!$value$plusargs("expect=%s", expect_path)) fail("no +expect=<file> given");
    fd = $fopen(expect_path, "r");
    if (fd == 0) fail($sformatf("cannot open expectation file %s", expect_path));

    line_number  = 0;
    have_latency = 1'b0;
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, tokens);

      latency_line = tokens[0] == "L" && tokens.size() == 2 && !have_latency;
      latency_line = latency_line && parse_dec(tokens[1], value);
      cut_beats = 0;
      frame_line = tokens[0] == "F" && tokens.size() inside {3, 4} && have_latency;
      frame_line = frame_line && parse_dec(tokens[1], value) && parse_dec(tokens[2], exact);
      frame_line = frame_line && exact inside {0, 1};
      if (frame_line && tokens.size() == 4) begin
        frame_line = parse_dec(tokens[3], cut_beats) && cut_beats > 0;
        frame_line = frame_line && cut_beats < longint'(FrameBeats);
      end
      beat_line = tokens.size() == 1 && tokens[0].len() == 32;
      beat_line = beat_line && expect_beat.size() < expect_t0.size() * FrameBeats;
      beat_line = beat_line && parse_hex(tokens[0], 128, beat_value);

      if (latency_line) begin
        if (value != Latency) begin
          fail($sformatf(
               "%s line %0d: L %0d, the %s build has %0d",
               expect_path,
               line_number,
               value,
               BuildName,
               Latency
               ));
        end
        have_latency = 1'b1;
      end else if (frame_line) begin
        if (expect_beat.size() != expect_t0.size() * FrameBeats) begin
          fail($sformatf("%s line %0d: previous frame is short", expect_path, line_number));
        end
        expect_t0.push_back(value);
        expect_exact.push_back(exact == 1);
        expect_cut.push_back(int'(cut_beats));
        expect_line.push_back(line_number);
      end else if (beat_line) begin
        expect_beat.push_back(beat_value);
      end else begin
        fail($sformatf("%s line %0d cannot be read: \"%s\"", expect_path, line_number, line));
      end
    end
    $fclose(fd);

    if (!have_latency) fail($sformatf("%s has no L line", expect_path));
    if (expect_beat.size() != expect_t0.size() * FrameBeats) begin
      fail($sformatf("%s ends inside a frame", expect_path));
    end
    $display("expectation %s: %0d frames", expect_path, expect_t0.size());
  end

  // REPORTING
  function automatic string frame_name(input int index);
    string kind;
    if (expect_exact[index]) kind = "exact";
    else kind = "order only";
    return $sformatf(
        "frame %0d (%s line %0d, T0 %0d, %s)",
        index,
        expect_path,
        expect_line[index],
        expect_t0[index],
        kind
    );
  endfunction

  function automatic logic [15:0] event_of(input int index);
    return expect_beat[FrameBeats*index][27:12];
  endfunction

  function automatic void mismatch(input int index, input int beat_index, input logic [127:0] got);
    logic [127:0] want;
    string header_line;
    string text;
    want = expect_beat[FrameBeats*index+beat_index];
    header_line = "";
    if (beat_index != 0) begin
      header_line = {"  frame header: ", describe_header(expect_beat[FrameBeats*index]), "\n"};
    end
    text = $sformatf("MISMATCH %s beat %0d at cycle %0d\n", frame_name(index), beat_index, cycle);
    text = {text, header_line, $sformatf("  expected %032h\n  observed %032h\n", want, got)};
    fail({text, describe_difference(beat_index, want, got)});
  endfunction

  // Event numbers advance by one per sent frame, and by more only across a dropped frame.
  function automatic void check_sequence(input logic [127:0] header);
    logic [15:0] event_number;
    logic [15:0] step;
    string where;
    event_number = header[27:12];
    where = $sformatf("frame %0d at cycle %0d", frame, cycle);
    if (have_previous) begin
      step = event_number - previous_event;
      if (step == 0 && header[11:0] == previous_bcid) begin
        repeated_frames++;
        fail($sformatf("%s repeats event %0d", where, event_number));
      end
      if ((!header[43] && step != 1) || (header[43] && step < 2)) sequence_breaks++;
      if (!header[43] && step != 1) begin
        fail($sformatf(
             "%s: event %0d follows %0d without the dropped-frame flag",
             where,
             event_number,
             previous_event
             ));
      end
      if (header[43] && step < 2) begin
        fail($sformatf(
             "%s: event %0d follows %0d with the dropped-frame flag",
             where,
             event_number,
             previous_event
             ));
      end
    end
    have_previous  = 1'b1;
    previous_event = event_number;
    previous_bcid  = header[11:0];
  endfunction

  // Frame spacing counts only exact frames of consecutive events.
  function automatic void measure(input int index);
    longint latency;
    longint gap;
    latency = first_beat_cycle - expect_t0[index];
    if (first_frame_cycle < 0) first_frame_cycle = first_beat_cycle;
    last_frame_cycle = first_beat_cycle;

    if (!expect_exact[index]) begin
      if (other_frames == 0 || latency < other_latency_min) other_latency_min = latency;
      if (other_frames == 0 || latency > other_latency_max) other_latency_max = latency;
      other_frames++;
      previous_exact_cycle = -1;
      return;
    end

    if (exact_frames == 0 || latency < exact_latency_min) exact_latency_min = latency;
    if (exact_frames == 0 || latency > exact_latency_max) exact_latency_max = latency;
    exact_frames++;
    if (previous_exact_cycle >= 0 && event_of(index) == event_of(index - 1) + 16'd1) begin
      gap = first_beat_cycle - previous_exact_cycle;
      if (gap_count == 0 || gap < gap_min) gap_min = gap;
      if (gap_count == 0 || gap > gap_max) gap_max = gap;
      gap_count++;
    end
    previous_exact_cycle = first_beat_cycle;
  endfunction

  // EXACT TIMING
  // An exact frame sends beat k at T0 + L + k, which needs TREADY high from T0 + L on.
  function automatic void check_exact(input bit taken);
    longint due_cycle;
    string  name;
    due_cycle = expect_t0[frame] + Latency + longint'(beat);
    name = frame_name(frame);
    if (cycle >= expect_t0[frame] + Latency && !tready) begin
      fail($sformatf("stimulus holds TREADY low at cycle %0d during exact %s", cycle, name));
    end
    if (cycle == due_cycle && !taken) begin
      fail($sformatf(
           "MISMATCH %s: beat %0d missing at cycle %0d (T0 + L + %0d)", name, beat, cycle, beat));
    end
    if (taken && cycle != due_cycle) begin
      fail($sformatf(
           "MISMATCH %s: beat %0d at cycle %0d, due at %0d (T0 + L + %0d)",
           name,
           beat,
           cycle,
           due_cycle,
           beat
           ));
    end
  endfunction

  // BEATS
  function automatic void take_beat();
    string text;
    if (frame >= expect_t0.size()) begin
      text = $sformatf(
          "MISMATCH beat %0d at cycle %0d after all %0d expected frames: %032h",
          beat,
          cycle,
          expect_t0.size(),
          tdata
      );
      if (beat == 0) text = {text, "\n  header observed: ", describe_header(tdata)};
      fail(text);
    end
    if (tdata != expect_beat[FrameBeats*frame+beat]) mismatch(frame, beat, tdata);
    if (beat == 0) begin
      first_beat_cycle = cycle;
      check_sequence(tdata);
    end
    if (expect_cut[frame] != 0 && beat == expect_cut[frame]) begin
      fail($sformatf(
           "MISMATCH %s: beat %0d at cycle %0d, the frame should be cut after %0d beats",
           frame_name(
               frame
           ),
           beat,
           cycle,
           expect_cut[frame]
           ));
    end
    if (beat == LastBeat) begin
      measure(frame);
      frame++;
      beat = 0;
    end else begin
      beat++;
    end
  endfunction

  // WATCHDOG
  // Counting pauses while TREADY is low, because backpressure may hold frames for any time.
  function automatic void watch(input bit taken);
    bit due;
    due = frame < expect_t0.size() && cycle >= expect_t0[frame] + Latency;
    if (taken || !due) begin
      stall_cycles = 0;
    end else if (tready) begin
      stall_cycles++;
      if (stall_cycles > StallLimit) begin
        fail($sformatf(
             "watchdog: no output beat in %0d ready cycles at cycle %0d while %s is due",
             StallLimit,
             cycle,
             frame_name(
                 frame
             )
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    bit taken;
    taken = tvalid && tready;
    if (in_reset) begin
      if (beat != 0 && frame < expect_t0.size() && beat == expect_cut[frame]) begin
        frames_cut++;
        frame++;
        beat = 0;
      end else if (beat != 0) begin
        fail({
             $sformatf("reset at cycle %0d cuts ", cycle),
             frame_name(frame),
             $sformatf(" after %0d beats", beat)
             });
      end else if (frame < expect_t0.size() && expect_cut[frame] != 0 &&
                   cycle > expect_t0[frame] + Latency) begin
        fail({
             $sformatf("reset at cycle %0d finds no beat of ", cycle),
             frame_name(frame),
             $sformatf(", which should be cut after %0d beats", expect_cut[frame])
             });
      end
      have_previous = 1'b0;
      stall_cycles  = 0;
    end else if (check_enable) begin
      if (frame < expect_t0.size() && expect_exact[frame]) check_exact(taken);
      if (taken) take_beat();
      watch(taken);
    end
  end

  // END OF TEST
  function automatic void finish(input string target, input string case_name, input longint slots,
                                 input longint min_frames, input longint min_exact);
    string tag;
    string name;
    if (frame < expect_t0.size()) name = frame_name(frame);
    if (beat != 0) fail($sformatf("%s incomplete at the end after %0d beats", name, beat));
    if (frame < expect_t0.size()) begin
      fail($sformatf(
           "MISMATCH only %0d of %0d expected frames received, missing %s\n%s%s",
           frame,
           expect_t0.size(),
           name,
           "  header expected: ",
           describe_header(
               expect_beat[FrameBeats*frame]
           )
           ));
    end

    tag = $sformatf("MEASURE target=%s build=%s case=%s", target, BuildName, case_name);
    $display("%s frames=%0d exact_frames=%0d order_only_frames=%0d slots=%0d", tag, frame,
             exact_frames, other_frames, slots);
    $display("%s expected_frames=%0d frames_missing=%0d frames_repeated=%0d sequence_breaks=%0d",
             tag, expect_t0.size(), expect_t0.size() - frame, repeated_frames, sequence_breaks);
    if (frames_cut > 0) $display("%s frames_cut_by_reset=%0d", tag, frames_cut);
    if (exact_frames > 0) begin
      $display("%s latency_min=%0d latency_max=%0d latency_variation=%0d latency_spec=%0d", tag,
               exact_latency_min, exact_latency_max, exact_latency_max - exact_latency_min,
               Latency);
    end
    if (other_frames > 0) begin
      $display("%s order_only_latency_min=%0d order_only_latency_max=%0d", tag, other_latency_min,
               other_latency_max);
    end
    if (frame > 1) begin
      $display(
          "%s cycles_per_frame=%.3f consecutive_gaps=%0d gap_min=%0d gap_max=%0d slot_cycles=%0d",
          tag, real'(last_frame_cycle - first_frame_cycle) / real'(frame - 1), gap_count, gap_min,
          gap_max, SlotCycles);
    end

    if (longint'(frame) < min_frames) begin
      fail($sformatf("%0d frames received, this test requires at least %0d", frame, min_frames));
    end
    if (min_exact > 0) begin
      if (exact_frames < min_exact) begin
        fail($sformatf("%0d exact frames, at least %0d required", exact_frames, min_exact));
      end
      if (exact_latency_min != Latency || exact_latency_max != Latency) begin
        fail($sformatf(
             "latency ranges from %0d to %0d cycles, required exactly %0d",
             exact_latency_min,
             exact_latency_max,
             Latency
             ));
      end
      if (gap_count + 1 < min_exact || gap_min != SlotCycles || gap_max != SlotCycles) begin
        fail($sformatf(
             "%0d gaps between exact frames of consecutive events, %0d to %0d cycles, required %0d gaps of %0d",
             gap_count,
             gap_min,
             gap_max,
             min_exact - 1,
             SlotCycles
             ));
      end
    end
  endfunction

endmodule
