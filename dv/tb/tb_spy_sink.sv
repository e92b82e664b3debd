module tb_spy_sink
  import tb_pkg::*;
#(
    parameter int unsigned NumLanes = 10
) (
    input  logic                        clk,
    input  longint                      cycle,
    input  logic                        check_enable,
    input  logic                        in_reset,
    input  logic                        stim_ready,
    input  logic   [        63:0]       tdata,
    input  logic                        tvalid,
    output logic                        tready,
    input  logic                        tlast,
    input  logic   [NumLanes-1:0][63:0] lane_data,
    input  logic   [NumLanes-1:0]       lane_valid
);

  localparam int InWords = 1 + FrameWords * NumLanes;
  localparam int OutWords = 1 + 2 * FrameBeats;
  localparam longint FirstWordLatest = 4;  // cycles from the command to the first word

  // EXPECTED PACKETS
  string spy_path;
  int packets = 0;
  longint command_cycle[$];
  bit is_input[$];
  bit cut[$];
  logic [63:0] descriptor[$];
  int base[$];  // first index of the packet's words in lane_words or out_words
  longint header_cycle[$];  // NumLanes entries per input packet
  logic [63:0] lane_words[$];  // filled from the lanes as the words pass
  logic [63:0] out_words[$];

  // PROGRESS
  int next = 0;
  int word = 0;
  bit started = 1'b0;
  bit held_valid = 1'b0;
  logic [63:0] held_data;
  logic held_last;
  bit reset_tail = 1'b0;  // first cycle after the internal reset
  longint words_taken = 0;
  longint packets_taken = 0;
  longint packets_cut = 0;
  longint ready_cycles = 0;

  // BACKPRESSURE
  typedef struct packed {
    longint at;
    longint length;
  } block_t;

  block_t blocks[$];
  longint blocked_until = 0;

  function automatic void add_block(input longint at, input longint length, input int line);
    if (length <= 0) fail($sformatf("stim line %0d: spy backpressure length %0d", line, length));
    blocks.push_back('{at: at, length: length});
  endfunction

  // LOADING
  initial begin
    int fd;
    int line_number;
    string line;
    string tokens[$];
    longint value;
    logic [127:0] number;
    int expected_packets;

    if (!$value$plusargs("spy=%s", spy_path)) fail("no +spy=<file> given");
    fd = $fopen(spy_path, "r");
    if (fd == 0) fail($sformatf("cannot open spy expectation file %s", spy_path));
    line_number = 0;
    expected_packets = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      line = strip(line);
      if (line.len() == 0) continue;
      split(line, tokens);
      if (expected_packets < 0) begin
        if (tokens.size() != 2 || tokens[0] != "Q" || !parse_dec(tokens[1], value)) begin
          fail($sformatf("%s line %0d: no Q line", spy_path, line_number));
        end
        expected_packets = int'(value);
        continue;
      end
      if (tokens.size() != 4 || tokens[0] != "P" || !parse_dec(
              tokens[1], value
          ) || !(tokens[2] inside {"in", "out"}) || !(tokens[3] inside {"0", "1"})) begin
        fail($sformatf("%s line %0d cannot be read: \"%s\"", spy_path, line_number, line));
      end
      command_cycle.push_back(value);
      is_input.push_back(tokens[2] == "in");
      cut.push_back(tokens[3] == "1");
      if ($fgets(line, fd) == 0 || !parse_hex(strip(line), 64, number)) begin
        fail($sformatf("%s: packet %0d has no descriptor", spy_path, packets));
      end
      line_number++;
      descriptor.push_back(number[63:0]);
      if (tokens[2] == "in") begin
        base.push_back(lane_words.size());
        if ($fgets(line, fd) == 0)
          fail($sformatf("%s: packet %0d has no H line", spy_path, packets));
        line_number++;
        split(strip(line), tokens);
        if (tokens.size() != NumLanes + 1 || tokens[0] != "H") begin
          fail($sformatf("%s line %0d: H line needs %0d lanes", spy_path, line_number, NumLanes));
        end
        for (int k = 0; k < NumLanes; k++) begin
          if (!parse_dec(tokens[1+k], value)) fail($sformatf("%s line %0d", spy_path, line_number));
          header_cycle.push_back(value);
          for (int i = 0; i < FrameWords; i++) lane_words.push_back(64'h0);
        end
      end else begin
        base.push_back(out_words.size());
        for (int i = 1; i < OutWords; i++) begin
          if ($fgets(line, fd) == 0 || !parse_hex(strip(line), 64, number)) begin
            fail($sformatf("%s: packet %0d is short", spy_path, packets));
          end
          line_number++;
          out_words.push_back(number[63:0]);
        end
      end
      packets++;
    end
    $fclose(fd);
    if (expected_packets != packets) begin
      fail($sformatf("%s lists %0d packets, Q says %0d", spy_path, packets, expected_packets));
    end
    $display("spy expectation %s: %0d packets", spy_path, packets);
  end

  // LANE RECORDING
  // The words of every lane are kept from the header cycle that the model names, so the input
  // packet is compared with what the lane BFM actually drove.
  function automatic void record_lanes();
    int in_packet;
    int index;
    longint header;
    longint offset;
    logic [63:0] value;
    in_packet = 0;
    for (int p = 0; p < packets; p++) begin
      if (!is_input[p]) continue;
      for (int k = 0; k < NumLanes; k++) begin
        header = header_cycle[in_packet*NumLanes+k];
        offset = cycle - header;
        if (header >= 0 && offset >= 0 && offset < longint'(FrameWords)) begin
          index = base[p] + k * FrameWords + int'(offset);
          value = 64'h0;
          if (lane_valid[k]) value = lane_data[k];
          lane_words[index] = value;
        end
      end
      in_packet++;
    end
  endfunction

  function automatic logic [63:0] expected_word(input int p, input int index);
    if (index == 0) return descriptor[p];
    if (is_input[p]) return lane_words[base[p]+index-1];
    return out_words[base[p]+index-1];
  endfunction

  function automatic int packet_words(input int p);
    return is_input[p] ? InWords : OutWords;
  endfunction

  // CHECKS
  function automatic string packet_name(input int p);
    string kind;
    kind = "output";
    if (is_input[p]) kind = "input";
    return $sformatf("spy packet %0d (%s buffer, command at cycle %0d)", p, kind, command_cycle[p]);
  endfunction

  function automatic void on_reset();
    if (tvalid) begin
      fail($sformatf("spy_tvalid_o high at cycle %0d, in reset or the first cycle after it", cycle
           ));
    end
    if (next < packets && command_cycle[next] < cycle && (started || cut[next])) begin
      if (!cut[next]) fail({packet_name(next), $sformatf(" cut by the reset at cycle %0d", cycle)});
      next++;
      packets_cut++;
    end
    started = 1'b0;
    word = 0;
    held_valid = 1'b0;
  endfunction

  function automatic void take();
    logic [63:0] want;
    if (next >= packets) begin
      fail($sformatf("spy word %016h at cycle %0d without an expected packet", tdata, cycle));
    end
    if (!started) begin
      if (cycle <= command_cycle[next]) begin
        fail({packet_name(next), $sformatf(" starts at cycle %0d, before its command", cycle)});
      end
      if (cycle > command_cycle[next] + FirstWordLatest) begin
        fail({packet_name(next), $sformatf(" starts at cycle %0d, later than allowed", cycle)});
      end
      started = 1'b1;
    end
    if (held_valid && (tdata != held_data || tlast != held_last)) begin
      fail(
          {
          packet_name(next), $sformatf(" word %0d changed without TREADY at cycle %0d", word, cycle)
          });
    end
    if (!tready) return;
    want = expected_word(next, word);
    if (tdata != want) begin
      fail({
           "MISMATCH ",
           packet_name(next),
           $sformatf(
               " word %0d at cycle %0d: expected %016h observed %016h", word, cycle, want, tdata
           )
           });
    end
    if (tlast != (word == packet_words(next) - 1)) begin
      fail({
           packet_name(next),
           $sformatf(" TLAST %0d on word %0d of %0d", tlast, word, packet_words(next))
           });
    end
    words_taken++;
    word++;
    if (word == packet_words(next)) begin
      if (cut[next]) fail({packet_name(next), " completed, the model expects a reset to cut it"});
      next++;
      word = 0;
      started = 1'b0;
      packets_taken++;
    end
  endfunction

  always @(posedge clk) begin
    record_lanes();
    if (check_enable) begin
      if (in_reset || reset_tail) begin
        on_reset();
      end else if (tvalid) begin
        take();
      end else begin
        if (started) fail({packet_name(next), $sformatf(" has a gap at cycle %0d", cycle)});
        if (next < packets && !cut[next] && cycle > command_cycle[next] + FirstWordLatest) begin
          fail({packet_name(next), $sformatf(" has not started by cycle %0d", cycle)});
        end
      end
      held_valid = tvalid && !tready && !in_reset;
      held_data  = tdata;
      held_last  = tlast;
      if (tready) ready_cycles++;
    end
    reset_tail = in_reset;
  end

  // DRIVER
  task automatic drive(input longint at);
    while (blocks.size() > 0 && blocks[0].at <= at) begin
      if (blocks[0].at < at) fail("spy backpressure applied too late");
      if (blocks[0].at + blocks[0].length > blocked_until) begin
        blocked_until = blocks[0].at + blocks[0].length;
      end
      void'(blocks.pop_front());
    end
    tready <= (at >= blocked_until);
  endtask

  initial begin
    wait (stim_ready);
    drive(0);
    forever begin
      @(posedge clk);
      drive(cycle + 1);
    end
  end

  // END OF TEST
  function automatic void finish();
    if (started)
      fail({packet_name(next), $sformatf(" incomplete at the end after %0d words", word)});
    if (next < packets) fail({"MISMATCH ", packet_name(next), " never arrived"});
    $display(
        "spy readout: %0d packets (%0d words) checked, %0d cut by reset, TREADY high in %0d cycles",
        packets_taken, words_taken, packets_cut, ready_cycles);
  endfunction

endmodule
