module tb_stream_sink
  import tb_pkg::*;
(
    input  logic           clk,
    input  longint         cycle,
    input  logic           check_enable,
    input  logic           in_reset,
    input  logic           stim_ready,
    input  logic   [127:0] tdata,
    input  logic           tvalid,
    output logic           tready,
    input  logic           tlast
);

  typedef struct packed {
    longint at;
    longint length;
    int     line;
  } block_t;

  block_t         blocks             [$];
  longint         blocked_until = 0;
  longint         blocked_cycles = 0;
  int             beat = 0;
  longint         frames = 0;
  logic           held_valid = 1'b0;
  logic   [127:0] held_data;
  logic           held_last;

  // FRAME IN PROGRESS
  // Open from its first offered beat until its TLAST beat is taken
  logic           frame_open = 1'b0;
  longint         frame_start;

  // LOADING
  function automatic void add_block(input longint at, input longint length, input int line);
    if (length <= 0) fail($sformatf("stim line %0d: backpressure length %0d", line, length));
    blocks.push_back('{at: at, length: length, line: line});
  endfunction

  // DRIVER
  task automatic drive(input longint at);
    while (blocks.size() > 0 && blocks[0].at <= at) begin
      if (blocks[0].at < at) begin
        fail($sformatf("stim line %0d: backpressure applied too late", blocks[0].line));
      end
      if (blocks[0].at + blocks[0].length > blocked_until) begin
        blocked_until = blocks[0].at + blocks[0].length;
      end
      void'(blocks.pop_front());
    end
    tready <= (at >= blocked_until);
  endtask

  // PROTOCOL CHECKS
  // A beat offered without TREADY must stay unchanged until it is taken, and inside a frame a
  // beat must be offered in every cycle with TREADY high. A reset ends the frame without TLAST.
  initial begin
    wait (stim_ready);
    drive(0);
    forever begin
      @(posedge clk);
      check();
      drive(cycle + 1);
    end
  end

  task automatic check();
    if (in_reset) begin
      held_valid = 1'b0;
      frame_open = 1'b0;
      beat = 0;
    end else if (check_enable) begin
      if (frame_open && !tvalid && tready) begin
        fail($sformatf(
             "stream bubble: TVALID low with TREADY high at cycle %0d before beat %0d of frame %0d, whose first beat was offered at cycle %0d",
             cycle,
             beat,
             frames,
             frame_start
             ));
      end
      if (tvalid && !frame_open) begin
        frame_open  = 1'b1;
        frame_start = cycle;
      end

      if (held_valid && !(tvalid && tdata == held_data && tlast == held_last)) begin
        fail($sformatf(
             "stream beat %0d offered without TREADY changed or withdrawn at cycle %0d", beat, cycle
             ));
      end

      if (tvalid && tready) begin
        if (tlast != (beat == LastBeat)) begin
          fail($sformatf(
               "stream TLAST %0d on beat %0d of frame %0d at cycle %0d, frames have %0d",
               tlast,
               beat,
               frames,
               cycle,
               FrameBeats
               ));
        end
        if (beat == LastBeat) begin
          beat = 0;
          frames++;
          frame_open = 1'b0;
        end else begin
          beat++;
        end
      end

      held_valid = tvalid && !tready;
      held_data  = tdata;
      held_last  = tlast;
      if (!tready) blocked_cycles++;
    end
  endtask

endmodule
