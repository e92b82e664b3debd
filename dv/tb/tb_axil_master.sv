module tb_axil_master
  import tb_pkg::*;
(
    input  logic          clk,
    input  longint        cycle,
    input  logic          check_enable,
    input  logic          in_reset,
    input  logic          stim_ready,
    output logic   [15:0] awaddr,
    output logic          awvalid,
    input  logic          awready,
    output logic   [31:0] wdata,
    output logic   [ 3:0] wstrb,
    output logic          wvalid,
    input  logic          wready,
    input  logic   [ 1:0] bresp,
    input  logic          bvalid,
    output logic          bready,
    output logic   [15:0] araddr,
    output logic          arvalid,
    input  logic          arready,
    input  logic   [31:0] rdata,
    input  logic   [ 1:0] rresp,
    input  logic          rvalid,
    output logic          rready
);

  typedef struct packed {
    longint      at;          // act cycle, one after the access is accepted
    longint      aw_at;       // cycle AW is accepted (AR for a read)
    longint      w_at;        // cycle W is accepted
    longint      aw_from;     // first cycle AW is presented (AR for a read)
    longint      w_from;      // first cycle W is presented
    longint      stall;       // cycles the response waits for its READY
    longint      early;       // cycles the first channel is presented before it is accepted
    bit          is_write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] check_mask;  // RDATA bits that are compared
    logic [1:0]  resp;
    bit          paired;      // SLVERR exactly when the STATUS read of its cycle shows pending
    bit          cut;         // ended by a reset, see add_write
    int          line;
  } access_t;

  access_t writes[$];
  access_t reads[$];
  access_t write_waiting[$];
  access_t read_waiting[$];
  access_t write_shown;
  access_t read_shown;
  bit write_active = 1'b0;  // write_shown still has a channel to present
  bit aw_taken;
  bit w_taken;
  bit read_active = 1'b0;
  longint writes_done = 0;
  longint reads_done = 0;
  longint split_writes = 0;
  longint stalled_responses = 0;
  longint withdrawn = 0;
  longint paired_refused = 0;
  longint paired_accepted = 0;
  longint cut_writes = 0;
  longint dropped_writes = 0;
  longint dropped_reads = 0;
  bit status_pending[longint];  // COMMIT_PENDING returned by the STATUS read of each cycle

  // LOADING
  // A positive lead presents AW that many cycles before W, a negative one W before AW, and the
  // later channel is accepted in the cycle before the act cycle. Early presents the first channel
  // that many cycles before it is accepted. A cut write with a lead never presents its later
  // channel, and a reset must come first. A cut write without a lead is accepted whole, and
  // rst_n is low in its act cycle.
  function automatic void add_write(
      input longint at, input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
      input logic [1:0] resp, input bit paired, input bit cut, input longint lead,
      input longint stall, input longint early, input int line);
    longint aw_at, w_at, aw_from, w_from, done, after;
    aw_at = (lead > 0) ? at - 1 - lead : at - 1;
    w_at = (lead < 0) ? at - 1 + lead : at - 1;
    aw_from = (aw_at <= w_at) ? aw_at - early : aw_at;
    w_from = (w_at <= aw_at) ? w_at - early : w_at;
    if (stall < 0 || early < 0) fail($sformatf("stim line %0d: negative stall or wait", line));
    if (cut && (stall != 0 || early != 0 || paired)) begin
      fail($sformatf("stim line %0d: a cut write has a stall or a wait", line));
    end
    if (writes.size() > 0) begin
      done  = writes[$].at + 1 + writes[$].stall;
      after = writes[$].at;
      // A reset may end a cut write with a lead anywhere after its taken channel, so the next
      // write may come before the cut one's act cycle. The driver fails it if the cut write is
      // still open when the next one is due.
      if (writes[$].cut && writes[$].aw_at != writes[$].w_at) begin
        done  = writes[$].aw_at < writes[$].w_at ? writes[$].aw_at : writes[$].w_at;
        after = done + 1;
      end
      if ((aw_at < w_at ? aw_at : w_at) <= done
          || (aw_from < w_from ? aw_from : w_from) < after) begin
        fail($sformatf("stim line %0d: write overlaps the previous one", line));
      end
    end
    writes.push_back('{at: at, aw_at: aw_at, w_at: w_at, aw_from: aw_from, w_from: w_from,
                     stall: stall, early: early, is_write: 1'b1, addr: addr, data: data,
                     strb: strb, check_mask: 32'h0, resp: resp, paired: paired, cut: cut,
                     line: line});
  endfunction

  // A cut read is accepted in the cycle before its act cycle, and rst_n is low in its act cycle
  function automatic void add_read(input longint at, input logic [15:0] addr,
                                   input logic [31:0] data, input logic [31:0] check_mask,
                                   input logic [1:0] resp, input bit cut, input longint stall,
                                   input longint early, input int line);
    longint done;
    if (stall < 0 || early < 0) fail($sformatf("stim line %0d: negative stall or wait", line));
    if (cut && (stall != 0 || early != 0)) begin
      fail($sformatf("stim line %0d: a cut read has a stall or a wait", line));
    end
    if (reads.size() > 0) begin
      done = reads[$].at + 1 + reads[$].stall;
      if (at - 1 <= done || at - 1 - early < reads[$].at) begin
        fail($sformatf("stim line %0d: read overlaps the previous one", line));
      end
    end
    reads.push_back('{at: at, aw_at: at - 1, w_at: at - 1, aw_from: at - 1 - early,
                    w_from: at - 1 - early, stall: stall, early: early, is_write: 1'b0,
                    addr: addr, data: data, strb: 4'h0, check_mask: check_mask, resp: resp,
                    paired: 1'b0, cut: cut, line: line});
  endfunction

  // REPORTING
  function automatic string describe(input access_t access);
    string name;
    name = register_name(access.addr);
    if (access.is_write) begin
      return $sformatf(
          "AXI write %s (0x%04h) data 0x%08h strobe %h acting at cycle %0d, stim line %0d",
          name,
          access.addr,
          access.data,
          access.strb,
          access.at,
          access.line
      );
    end
    return $sformatf(
        "AXI read %s (0x%04h) acting at cycle %0d, stim line %0d",
        name,
        access.addr,
        access.at,
        access.line
    );
  endfunction

  function automatic string response_name(input logic [1:0] resp);
    case (resp)
      2'd0: return "OKAY";
      2'd1: return "EXOKAY";
      2'd2: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic void check_response(input access_t access, input logic [1:0] resp,
                                         input logic [31:0] data);
    string text;
    text = describe(access);
    if (resp != access.resp) begin
      fail({text, " answered ", response_name(resp), ", expected ", response_name(access.resp)});
    end
    if (!access.is_write && ((data ^ access.data) & access.check_mask) != 0) begin
      fail({
           text,
           $sformatf(
               " returned 0x%08h, expected 0x%08h (bits 0x%08h compared)",
               data,
               access.data,
               access.check_mask
           )
           });
    end
  endfunction

  // DRIVER
  // Address and data lines carry noise while their valid is low. Each channel of a write is
  // presented from its own first cycle until it is taken.
  function automatic bit never_shown(input access_t access, input longint channel_at);
    // The later channel of a cut write with a lead
    return access.cut && access.aw_at != access.w_at && channel_at == access.at - 1;
  endfunction

  task automatic drive(input longint at);
    bit show_aw, show_w;
    longint first;
    if (!write_active && writes.size() > 0) begin
      first = writes[0].aw_from < writes[0].w_from ? writes[0].aw_from : writes[0].w_from;
      if (first < at) fail({describe(writes[0]), " presented too late"});
      if (first == at) begin
        write_shown  = writes.pop_front();
        write_active = 1'b1;
        aw_taken     = 1'b0;
        w_taken      = 1'b0;
        if (write_shown.aw_at != write_shown.w_at && !write_shown.cut) split_writes++;
      end
    end
    if (!read_active && reads.size() > 0) begin
      if (reads[0].aw_from < at) fail({describe(reads[0]), " presented too late"});
      if (reads[0].aw_from == at) begin
        read_shown  = reads.pop_front();
        read_active = 1'b1;
      end
    end

    show_aw = write_active && !aw_taken && at >= write_shown.aw_from &&
        !never_shown(write_shown, write_shown.aw_at);
    show_w = write_active && !w_taken && at >= write_shown.w_from &&
        !never_shown(write_shown, write_shown.w_at);
    awvalid <= show_aw;
    awaddr  <= show_aw ? write_shown.addr : 16'($urandom());
    wvalid  <= show_w;
    wdata   <= show_w ? write_shown.data : $urandom();
    wstrb   <= show_w ? write_shown.strb : 4'($urandom());
    arvalid <= read_active;
    araddr  <= read_active ? read_shown.addr : 16'($urandom());

    // READY is low over the stall that follows each expected response
    bready  <= !(write_waiting.size() > 0 && at < write_waiting[0].at + 1 + write_waiting[0].stall);
    rready  <= !(read_waiting.size() > 0 && at < read_waiting[0].at + 1 + read_waiting[0].stall);
  endtask

  // CHECKS
  // Every channel must be taken in its planned cycle, and the response must appear in the cycle
  // after the act cycle and stay unchanged until it is taken.
  logic [ 1:0] held_bresp;
  logic [ 1:0] held_rresp;
  logic [31:0] held_rdata;

  task automatic check_write_response();
    access_t access;
    if (write_waiting.size() == 0 || cycle <= write_waiting[0].at) begin
      if (bvalid) fail($sformatf("AXI BVALID at cycle %0d without an outstanding write", cycle));
      return;
    end
    access = write_waiting[0];
    if (!bvalid) fail({describe(access), $sformatf(" got no response at cycle %0d", cycle)});
    if (cycle > access.at + 1 && bresp != held_bresp) begin
      fail({describe(access), $sformatf(" BRESP changed at cycle %0d while BREADY was low", cycle)
           });
    end
    held_bresp = bresp;
    if (bready) begin
      if (access.paired) begin
        if (!status_pending.exists(access.at)) begin
          fail({describe(access), " has no STATUS read in its cycle to pair with"});
        end
        access.resp = status_pending[access.at] ? 2'd2 : 2'd0;
        if (status_pending[access.at]) paired_refused++;
        else paired_accepted++;
        void'(write_waiting.pop_front());
        check_response(access, bresp, 32'h0);
      end else begin
        check_response(write_waiting.pop_front(), bresp, 32'h0);
      end
      writes_done++;
      if (access.stall > 0) stalled_responses++;
    end
  endtask

  task automatic check_read_response();
    access_t access;
    if (read_waiting.size() == 0 || cycle <= read_waiting[0].at) begin
      if (rvalid) fail($sformatf("AXI RVALID at cycle %0d without an outstanding read", cycle));
      return;
    end
    access = read_waiting[0];
    if (!rvalid) fail({describe(access), $sformatf(" got no response at cycle %0d", cycle)});
    if (cycle > access.at + 1 && (rresp != held_rresp || rdata != held_rdata)) begin
      fail({
           describe(access),
           $sformatf(" RDATA or RRESP changed at cycle %0d while RREADY was low", cycle)
           });
    end
    held_rresp = rresp;
    held_rdata = rdata;
    if (rready) begin
      if (access.addr == 16'h000C) status_pending[access.at] = rdata[1];
      check_response(read_waiting.pop_front(), rresp, rdata);
      reads_done++;
      if (access.stall > 0) stalled_responses++;
    end
  endtask

  task automatic check();
    // Reset withdraws a response that has not been taken, and an access that has not acted
    // gets none
    if (in_reset) begin
      foreach (write_waiting[i]) begin
        if (write_waiting[i].cut) dropped_writes++;
        else withdrawn++;
      end
      foreach (read_waiting[i]) begin
        if (read_waiting[i].cut) dropped_reads++;
        else withdrawn++;
      end
      write_waiting.delete();
      read_waiting.delete();
    end else begin
      if (write_waiting.size() > 0 && write_waiting[0].cut && cycle >= write_waiting[0].at) begin
        fail({describe(write_waiting[0]), $sformatf(" was not cut by a reset at cycle %0d", cycle)
             });
      end
      if (read_waiting.size() > 0 && read_waiting[0].cut && cycle >= read_waiting[0].at) begin
        fail({describe(read_waiting[0]), $sformatf(" was not cut by a reset at cycle %0d", cycle)});
      end
      if (check_enable) begin
        check_read_response();
        check_write_response();
      end
    end

    // CUT WRITES
    // Reset forgets a write with one channel taken. Until then the taken channel's ready stays
    // low and the other one's high.
    if (write_active && write_shown.cut && write_shown.aw_at != write_shown.w_at) begin
      if (in_reset) begin
        write_active = 1'b0;
        cut_writes++;
      end else if (cycle >= write_shown.at) begin
        fail({describe(write_shown), $sformatf(" was not cut by a reset at cycle %0d", cycle)});
      end else if (check_enable && (aw_taken || w_taken)
                   && (aw_taken ? (awready || !wready) : (wready || !awready))) begin
        fail({
             describe(write_shown),
             aw_taken ? " with AW" : " with W",
             $sformatf(" taken alone: awready %0d wready %0d at cycle %0d", awready, wready, cycle)
             });
      end
    end

    // A channel presented while a response waits is held off until the cycle after the
    // response is taken
    if (awvalid && cycle < write_shown.aw_at) begin
      if (awready)
        fail({describe(write_shown), $sformatf(" AW accepted early at cycle %0d", cycle)});
    end else if (awvalid) begin
      if (!awready)
        fail({describe(write_shown), $sformatf(" AW not accepted at cycle %0d", cycle)});
      aw_taken = 1'b1;
    end
    if (wvalid && cycle < write_shown.w_at) begin
      if (wready) fail({describe(write_shown), $sformatf(" W accepted early at cycle %0d", cycle)});
    end else if (wvalid) begin
      if (!wready) fail({describe(write_shown), $sformatf(" W not accepted at cycle %0d", cycle)});
      w_taken = 1'b1;
    end
    if (write_active && aw_taken && w_taken) begin
      if (cycle != write_shown.at - 1) begin
        fail({describe(write_shown), $sformatf(" accepted at cycle %0d", cycle)});
      end
      write_waiting.push_back(write_shown);
      write_active = 1'b0;
    end
    if (arvalid && cycle < read_shown.aw_at) begin
      if (arready) fail({describe(read_shown), $sformatf(" accepted early at cycle %0d", cycle)});
    end else if (arvalid) begin
      if (!arready) fail({describe(read_shown), " not accepted (arready 0)"});
      read_waiting.push_back(read_shown);
      read_active = 1'b0;
    end
  endtask

  initial begin
    wait (stim_ready);
    drive(0);
    forever begin
      @(posedge clk);
      check();
      drive(cycle + 1);
    end
  end

  // END OF TEST
  function automatic void finish();
    int unsent;
    int unanswered;
    unsent = writes.size() + reads.size() + int'(write_active) + int'(read_active);
    unanswered = write_waiting.size() + read_waiting.size();
    if (unsent + unanswered != 0) begin
      fail($sformatf(
           "AXI accesses left at the end: %0d not presented, %0d not answered", unsent, unanswered
           ));
    end
    $display("AXI4-Lite: %0d writes (%0d with AW and W apart) and %0d reads checked, %0d %s",
             writes_done, split_writes, reads_done, stalled_responses,
             "responses held by READY low");
    if (withdrawn > 0) $display("AXI4-Lite: %0d responses withdrawn by reset", withdrawn);
    if (cut_writes > 0)
      $display("AXI4-Lite: %0d writes cut by reset after one channel", cut_writes);
    if (dropped_writes > 0)
      $display("AXI4-Lite: %0d writes dropped by a reset before their act cycle", dropped_writes);
    if (dropped_reads > 0)
      $display("AXI4-Lite: %0d reads dropped by a reset before their act cycle", dropped_reads);
    if (paired_refused + paired_accepted > 0) begin
      $display("AXI4-Lite: %0d writes paired with a STATUS read, %0d refused and %0d accepted",
               paired_refused + paired_accepted, paired_refused, paired_accepted);
    end
  endfunction

endmodule
