`include "unit_check.svh"

// Spy bench for one build: arming, captures and readout of the register unit against the Spy section.
module tb_front_spy
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned Seed = 1,
    parameter string Name = "large"
) (
    input  logic clk,
    output logic done
);

  localparam int NL = Cfg.num_lanes;
  localparam int Words = 74;
  localparam int Period = 90;
  localparam int Lat = Cfg.latency;
  localparam int FirstT0 = 300;
  localparam int InWords = 1 + Words * NL;
  localparam int OutWords = 81;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  localparam logic [15:0] SpyCtrl = 16'h0300;
  localparam logic [15:0] SpyStatus = 16'h0304;
  localparam logic [15:0] SpyMatch = 16'h0308;
  localparam logic [15:0] SpyEvent = 16'h030C;
  localparam logic [31:0] Arm = 32'h1;
  localparam logic [31:0] Disarm = 32'h2;
  localparam logic [31:0] ReadIn = 32'h4;
  localparam logic [31:0] ReadOut = 32'h8;

  // SPY_STATUS bits
  localparam int StArmed = 0;
  localparam int StTriggered = 1;
  localparam int StInCaptured = 2;
  localparam int StOutCaptured = 3;
  localparam int StOutDropped = 4;
  localparam int StReading = 5;
  localparam int StReadSel = 6;

  // DUT SIGNALS
  logic                             rst_n = 1'b1;
  logic              [  15:0]       awaddr = '0;
  logic                             awvalid = 1'b0;
  logic                             awready;
  logic              [  31:0]       wdata = '0;
  logic              [   3:0]       wstrb = '0;
  logic                             wvalid = 1'b0;
  logic                             wready;
  logic              [   1:0]       bresp;
  logic                             bvalid;
  logic              [  15:0]       araddr = '0;
  logic                             arvalid = 1'b0;
  logic                             arready;
  logic              [  31:0]       rdata;
  logic              [   1:0]       rresp;
  logic                             rvalid;

  logic              [NL-1:0][63:0] lane_data = '0;
  logic              [NL-1:0]       lane_valid = '0;
  logic              [NL-1:0]       lane_accept = '0;
  logic                             t0 = 1'b0;
  cct_tag_t                         t0_tag = '0;
  logic                             fail_valid = 1'b0;
  logic              [NL-1:0]       fail_mask = '0;
  logic                             report_valid = 1'b0;
  cct_frame_report_t                report = '0;
  logic              [ 127:0]       out_tdata = '0;
  logic                             out_tvalid = 1'b0;
  logic                             out_tready = 1'b0;
  logic                             out_tlast = 1'b0;
  logic              [  63:0]       spy_tdata;
  logic                             spy_tvalid;
  logic                             spy_tready = 1'b0;
  logic                             spy_tlast;

  logic              [NL-1:0]       lane_enable;
  logic                             resync_cmd;
  cct_settings_t                    settings_active;
  cct_settings_t                    settings_shadow;
  logic                             commit_pending;
  logic                             cal_bank;
  logic                             copy_now;
  logic                             tbl_wr_en;
  logic              [  11:0]       tbl_wr_addr;
  logic              [  31:0]       tbl_wr_data;
  logic              [   3:0]       tbl_wr_strb;
  logic                             tbl_rd_en;
  logic              [  11:0]       tbl_rd_addr;

  cct_csr_spy #(
      .Cfg(Cfg)
  ) u_csr_spy (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (awaddr),
      .s_axil_awvalid_i    (awvalid),
      .s_axil_awready_o    (awready),
      .s_axil_wdata_i      (wdata),
      .s_axil_wstrb_i      (wstrb),
      .s_axil_wvalid_i     (wvalid),
      .s_axil_wready_o     (wready),
      .s_axil_bresp_o      (bresp),
      .s_axil_bvalid_o     (bvalid),
      .s_axil_bready_i     (1'b1),
      .s_axil_araddr_i     (araddr),
      .s_axil_arvalid_i    (arvalid),
      .s_axil_arready_o    (arready),
      .s_axil_rdata_o      (rdata),
      .s_axil_rresp_o      (rresp),
      .s_axil_rvalid_o     (rvalid),
      .s_axil_rready_i     (1'b1),
      .lane_enable_o       (lane_enable),
      .resync_o            (resync_cmd),
      .settings_active_o   (settings_active),
      .settings_shadow_o   (settings_shadow),
      .commit_pending_o    (commit_pending),
      .bank_o              (cal_bank),
      .commit_apply_i      (1'b0),
      .copy_now_o          (copy_now),
      .copy_done_i         (1'b0),
      .tbl_wr_en_o         (tbl_wr_en),
      .tbl_wr_addr_o       (tbl_wr_addr),
      .tbl_wr_data_o       (tbl_wr_data),
      .tbl_wr_strb_o       (tbl_wr_strb),
      .tbl_rd_en_o         (tbl_rd_en),
      .tbl_rd_addr_o       (tbl_rd_addr),
      .tbl_rd_data_i       ('0),
      .locked_i            (1'b1),
      .ever_locked_i       (1'b1),
      .resync_active_i     (1'b0),
      .phase_i             ('0),
      .lane_skew_i         ('0),
      .lane_err_i          ('0),
      .frame_report_valid_i(report_valid),
      .frame_report_i      (report),
      .lane_data_i         (lane_data),
      .lane_valid_i        (lane_valid),
      .lane_accept_i       (lane_accept),
      .t0_i                (t0),
      .t0_tag_i            (t0_tag),
      .lane_fail_valid_i   (fail_valid),
      .lane_fail_i         (fail_mask),
      .out_tdata_i         (out_tdata),
      .out_tvalid_i        (out_tvalid),
      .out_tready_i        (out_tready),
      .out_tlast_i         (out_tlast),
      .spy_tdata_o         (spy_tdata),
      .spy_tvalid_o        (spy_tvalid),
      .spy_tready_i        (spy_tready),
      .spy_tlast_o         (spy_tlast)
  );

  // CYCLE COUNT
  // Inputs change at the falling edge, so everything driven while cyc is c is seen in cycle c.
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string msg);
    `UNIT_FAIL($sformatf("[%s spy] cycle %0d: %s", Name, cyc, msg));
  endtask

  task automatic at_cycle(int n);
    if (cyc > n) fail($sformatf("scenario late for cycle %0d", n));
    while (cyc < n) @(negedge clk);
  endtask

  // TRAFFIC
  // Slots are planned one at a time ahead of the driver. Every planned word is kept by cycle, so
  // the expected input buffer is read back from what was driven.
  typedef struct {
    int            t0;
    seq_t          seq;
    bcid_t         bcid;
    bit            resync;
    bit            dropped;
    logic [NL-1:0] fail;
    int            header[NL];  // accepted header cycle, -1 for none
  } slot_t;

  slot_t slots[$];
  logic [63:0] drive_data[int][NL];
  logic [NL-1:0] drive_valid[int];
  logic [NL-1:0] drive_accept[int];
  int planned_until = 0;
  seq_t next_seq = 0;
  bcid_t next_bcid = 12'd100;
  int next_t0 = FirstT0;

  // Plan controls for the next slots
  bit plan_resync[int];  // by T0
  bit plan_drop[int];
  int lane_kinds_seen[6];

  function automatic void plan_word(int c, int k, bit valid, logic [63:0] data);
    if (!drive_valid.exists(c)) begin
      drive_valid[c]  = '0;
      drive_accept[c] = '0;
      for (int j = 0; j < NL; j++) drive_data[c][j] = {$urandom, $urandom};
    end
    drive_valid[c][k] = valid;
    drive_data[c][k]  = valid ? data : {$urandom, $urandom};
  endfunction

  function automatic void plan_slot();
    slot_t s;
    int kind;
    int skew;
    int gap_at;
    int gap_len;
    s.t0 = next_t0;
    s.seq = next_seq;
    s.bcid = next_bcid;
    s.resync = plan_resync.exists(s.t0);
    s.dropped = plan_drop.exists(s.t0);
    s.fail = NL'({$urandom, $urandom});
    if (s.resync) s.fail = '0;
    for (int c = s.t0 - 1; c < s.t0 + Period - 1; c++) begin
      for (int k = 0; k < NL; k++)
      plan_word(c, k, 1'($urandom_range(0, 3) == 0), {$urandom, $urandom});
    end
    for (int k = 0; k < NL; k++) begin
      // 0 in time, 1 late up to 16, 2 missing, 3 gap, 4 header inside the frame, 5 too late
      kind = $urandom_range(0, 5);
      lane_kinds_seen[kind]++;
      skew = kind == 0 ? 0 : $urandom_range(0, 16);
      s.header[k] = -1;
      if (kind == 2) continue;
      if (kind == 5) begin
        plan_word(s.t0 + 16 + $urandom_range(1, 3), k, 1'b1, {$urandom, $urandom});
        continue;
      end
      s.header[k] = s.t0 - 1 + skew;
      gap_at = $urandom_range(1, Words - 1);
      gap_len = $urandom_range(1, 4);
      for (int i = 0; i < Words; i++) begin
        plan_word(s.header[k] + i, k, !(kind == 3 && i >= gap_at && i < gap_at + gap_len), {
                  $urandom, $urandom});
      end
      drive_accept[s.header[k]][k] = 1'b1;
    end
    slots.push_back(s);
    next_seq++;
    next_bcid = bcid_t'((32'(next_bcid) + 9) % 3564);
    next_t0 += Period;
    planned_until = s.t0 + Period - 1;
  endfunction

  function automatic int slot_index(int t0_cycle);
    foreach (slots[i]) if (slots[i].t0 == t0_cycle) return i;
    return -1;
  endfunction

  // Output frames waiting for the stream, beat 0 first
  typedef logic [39:0][127:0] frame_t;
  frame_t frame_of[int];  // by slot index
  int out_queue[$];
  int out_slot = -1;
  int out_beat = 0;
  int out_sent = 0;
  bit out_hold = 0;  // tready low, as for a full stream

  function automatic void make_frame(int i);
    frame_t f;
    for (int b = 0; b < 40; b++) f[b] = {$urandom, $urandom, $urandom, $urandom};
    f[0][11:0]  = slots[i].bcid;
    f[0][27:12] = slots[i].seq;
    frame_of[i] = f;
  endfunction

  // DRIVER
  bit traffic_on = 0;
  int traffic_start = 0;

  always @(negedge clk) begin
    int i;
    if (!rst_n) begin
      out_slot = -1;
      out_queue.delete();
    end

    // stream transfer of the previous cycle
    if (out_tvalid && out_tready) begin
      out_beat++;
      if (out_beat == 40) begin
        out_slot = -1;
        out_sent++;
      end
    end

    while (traffic_on && planned_until < cyc + 2 * Period) plan_slot();

    lane_valid  = drive_valid.exists(cyc) ? drive_valid[cyc] : '0;
    lane_accept = drive_accept.exists(cyc) ? drive_accept[cyc] : '0;
    for (int k = 0; k < NL; k++) lane_data[k] = drive_valid.exists(cyc) ? drive_data[cyc][k] : '0;

    t0 = 1'b0;
    fail_valid = 1'b0;
    report_valid = 1'b0;
    report = '0;
    t0_tag = cct_tag_t'({$urandom, $urandom, $urandom, $urandom});
    i = slot_index(cyc);
    if (traffic_on && i >= 0 && cyc >= traffic_start) begin
      t0 = 1'b1;
      t0_tag.seq = slots[i].seq;
      t0_tag.bcid = slots[i].bcid;
      t0_tag.resync = slots[i].resync;
    end
    i = slot_index(cyc - Period);
    if (traffic_on && i >= 0 && cyc - Period >= traffic_start) begin
      fail_valid = 1'b1;
      fail_mask  = slots[i].fail;
    end
    i = slot_index(cyc - Lat);
    if (traffic_on && i >= 0 && cyc - Lat >= traffic_start) begin
      report_valid = 1'b1;
      report = cct_frame_report_t'({$urandom, $urandom});
      report.dropped = slots[i].dropped;
      if (!slots[i].dropped) begin
        make_frame(i);
        out_queue.push_back(i);
      end
    end

    // output stream with gaps on both sides
    if (out_slot < 0 && out_queue.size() != 0) begin
      out_slot = out_queue.pop_front();
      out_beat = 0;
    end
    out_tready = 1'($urandom_range(0, 4) != 0) && !out_hold;
    out_tvalid = out_slot >= 0 && $urandom_range(0, 5) != 0;
    out_tdata  = out_slot >= 0 ? frame_of[out_slot][out_beat] : '0;
    out_tlast  = out_tvalid && out_beat == 39;
    if (!out_tvalid) out_tdata = {$urandom, $urandom, $urandom, $urandom};
  end

  // BUS
  task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                       output logic [1:0] resp, output int accepted);
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    accepted = cyc;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid) @(negedge clk);
    resp = bresp;
  endtask

  task automatic write_expect(logic [15:0] addr, logic [31:0] data, logic [1:0] want,
                              output int accepted);
    logic [1:0] resp;
    write(addr, data, 4'hF, resp, accepted);
    if (resp !== want) begin
      fail($sformatf("write %h to %h answered %0d, expected %0d", data, addr, resp, want));
    end
  endtask

  task automatic command(logic [31:0] data, logic [1:0] want);
    int accepted;
    write_expect(SpyCtrl, data, want, accepted);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output int accepted);
    araddr  = addr;
    arvalid = 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    accepted = cyc;
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
  endtask

  task automatic status(output logic [31:0] value);
    logic [1:0] resp;
    int accepted;
    read(SpyStatus, value, resp, accepted);
    if (resp !== Okay) fail("SPY_STATUS read refused");
  endtask

  task automatic expect_status(logic [31:0] want, string what);
    logic [31:0] value;
    status(value);
    if (value !== want) fail($sformatf("%s: SPY_STATUS %h, expected %h", what, value, want));
  endtask

  // Reads SPY_STATUS so that the reads act in cycles first, first+3 and on up to last, and keeps
  // each value by its act cycle. A read accepted in cycle c acts in c+1 and answers in c+2.
  logic [31:0] polled[int];

  task automatic status_at(int act);
    at_cycle(act - 1);
    araddr  = SpyStatus;
    arvalid = 1'b1;
    @(posedge clk);
    if (!arready || cyc != act - 1)
      fail($sformatf("status read for cycle %0d not accepted in time", act));
    @(negedge clk);
    arvalid = 1'b0;
    @(negedge clk);
    if (rvalid !== 1'b1) fail($sformatf("status read of cycle %0d not answered", act));
    polled[act] = rdata;
  endtask

  task automatic poll_status(int first, int last);
    polled.delete();
    for (int c = first; c <= last; c += 3) status_at(c);
  endtask

  // Waits for a status bit, polling at leisure.
  task automatic wait_status(int bit_index, logic value, int limit);
    logic [31:0] v;
    int start;
    start = cyc;
    do begin
      status(v);
      if (cyc - start > limit) fail($sformatf("SPY_STATUS bit %0d not %0d", bit_index, value));
    end while (v[bit_index] !== value);
  endtask

  // SPY SINK
  // Collects packets with a ready pattern set by the scenario, and checks the stream rules.
  int ready_mode = 0;  // 0 always, 1 random, 2 long stalls
  logic [63:0] packet[$];
  int packets_done = 0;
  int first_valid_cycle = -1;
  int last_transfer = 0;
  logic hold_valid = 0;
  logic [63:0] hold_data;
  logic hold_last;
  bit in_packet = 0;
  bit reset_seen = 0;

  // The ready of a cycle is chosen first, so a word offered with it is taken in this cycle.
  always @(negedge clk) begin
    case (ready_mode)
      0: spy_tready = 1'b1;
      1: spy_tready = 1'($urandom_range(0, 2) != 0);
      default: spy_tready = ($urandom_range(0, 40) == 0) ? ~spy_tready : spy_tready;
    endcase
    if (!rst_n) begin
      // the reset may be asserted at this very edge, so the port is checked from the next one
      hold_valid = 0;
      in_packet  = 0;
      if (reset_seen && spy_tvalid !== 1'b0) fail("spy word during reset");
      reset_seen = 1;
    end else begin
      reset_seen = 0;
      if (hold_valid && (spy_tvalid !== 1'b1 || spy_tdata !== hold_data || spy_tlast !== hold_last))
        fail("spy word changed under backpressure");
      if (in_packet && spy_tvalid !== 1'b1) fail("gap inside a spy packet");
      if (spy_tvalid && first_valid_cycle < 0) first_valid_cycle = cyc;
      if (spy_tvalid && spy_tready) begin
        packet.push_back(spy_tdata);
        in_packet = !spy_tlast;
        if (spy_tlast) begin
          packets_done++;
          last_transfer = cyc;
        end
        hold_valid = 0;
      end else begin
        hold_valid = spy_tvalid;
        hold_data  = spy_tdata;
        hold_last  = spy_tlast;
        if (spy_tvalid) in_packet = 1;
      end
    end
  end

  // EXPECTED PACKETS
  function automatic logic [63:0] descriptor(slot_t s, bit out);
    logic [63:0] d;
    d = '0;
    d[15:0] = s.seq;
    d[27:16] = s.bcid;
    d[63:56] = out ? 8'h5B : 8'h5A;
    if (!out) begin
      for (int k = 0; k < NL; k++) begin
        d[28+k] = s.fail[k];
        d[38+k] = s.header[k] >= 0;
      end
    end
    return d;
  endfunction

  function automatic void expect_in(slot_t s, output logic [63:0] want[$]);
    int h;
    want.delete();
    want.push_back(descriptor(s, 0));
    for (int k = 0; k < NL; k++) begin
      h = s.header[k];
      for (int i = 0; i < Words; i++) begin
        if (h < 0 || !drive_valid[h+i][k]) want.push_back('0);
        else want.push_back(drive_data[h+i][k]);
      end
    end
  endfunction

  function automatic void expect_out(int index, output logic [63:0] want[$]);
    want.delete();
    want.push_back(descriptor(slots[index], 1));
    for (int b = 0; b < 40; b++) begin
      want.push_back(frame_of[index][b][63:0]);
      want.push_back(frame_of[index][b][127:64]);
    end
  endfunction

  int words_checked = 0;

  task automatic read_buffer(bit out, int index, int mode);
    logic [63:0] want[$];
    int accepted;
    int packets_before;
    if (out) expect_out(index, want);
    else expect_in(slots[index], want);
    ready_mode = mode;
    packet.delete();
    packets_before = packets_done;
    first_valid_cycle = -1;
    write_expect(SpyCtrl, out ? ReadOut : ReadIn, Okay, accepted);
    while (packets_done == packets_before) @(negedge clk);
    if (first_valid_cycle < 0 || first_valid_cycle > accepted + 5) begin
      fail($sformatf(
           "first spy word in cycle %0d, command accepted in %0d", first_valid_cycle, accepted));
    end
    if (packet.size() != want.size()) begin
      fail($sformatf(
           "%s packet of %0d words, expected %0d",
           out ? "output" : "input",
           packet.size(),
           want.size()
           ));
    end
    foreach (want[i]) begin
      if (packet[i] !== want[i]) begin
        fail(
            $sformatf(
            "%s packet word %0d is %h, expected %h", out ? "output" : "input", i, packet[i], want[i]
            ));
      end
    end
    words_checked += want.size();
    @(negedge clk);
  endtask

  // SCENARIO
  // Waits for the spy event of an arm and checks SPY_EVENT.
  task automatic expect_event(int index);
    logic [31:0] v;
    logic [1:0] resp;
    int accepted;
    read(SpyEvent, v, resp, accepted);
    if (v !== {4'h0, slots[index].bcid, slots[index].seq}) begin
      fail($sformatf("SPY_EVENT %h, expected slot at %0d", v, slots[index].t0));
    end
  endtask

  // Sends a SPY_CTRL command that must act in cycle at, so it is accepted in the cycle before.
  task automatic command_at(int at, logic [31:0] data);
    at_cycle(at - 1);
    awaddr  = SpyCtrl;
    wdata   = data;
    wstrb   = 4'h1;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    @(posedge clk);
    if (!(awready && wready) || cyc != at - 1)
      fail($sformatf("command %h not accepted in the cycle before %0d", data, at));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid) @(negedge clk);
    if (bresp !== Okay) fail($sformatf("command %h refused", data));
  endtask

  // Arms in cycle at and returns the first slot whose T0 is later and that the spy takes.
  task automatic arm_at(int at, logic [31:0] match);
    int accepted;
    write_expect(SpyMatch, match, Okay, accepted);
    command_at(at, Arm);
  endtask

  function automatic int spy_slot(int armed_at, logic [31:0] match);
    foreach (slots[i]) begin
      if (slots[i].t0 > armed_at && !slots[i].resync &&
          (!match[16] || slots[i].bcid == match[11:0]))
        return i;
    end
    return -1;
  endfunction

  function automatic void plan_until(int cycle);
    while (planned_until < cycle) plan_slot();
  endfunction

  int captures = 0;
  int drops = 0;

  // Full capture of the slot after an arm acting in cycle at, with refusals and reads. With timing
  // 1 or 2 the status edges are polled from the cycle before (1) or of (2) each edge, so two
  // captures together see both sides of every edge.
  task automatic capture_and_read(int at, logic [31:0] match, int timing, int mode);
    int i;
    int t;
    logic [31:0] v;
    arm_at(at, match);
    plan_until(at + 8 * Period);
    i = spy_slot(at, match);
    if (i < 0) fail("scenario has no spy slot");
    t = slots[i].t0;
    if (timing != 0) begin
      poll_status(t + timing, t + timing + 3);
      foreach (polled[c]) begin
        if (polled[c][StTriggered] !== (c >= t + 2))
          fail($sformatf("TRIGGERED %0d in cycle T0+%0d", polled[c][StTriggered], c - t));
        if (polled[c][StArmed] !== 1'b1) fail("ARMED clear while waiting");
      end
    end
    if (cyc < t + 3) at_cycle(t + 3);
    expect_event(i);
    command(ReadIn, Slverr);
    if (timing != 0) begin
      poll_status(t + 89 + timing, t + 92 + timing);
      foreach (polled[c]) begin
        if (polled[c][StInCaptured] !== (c >= t + 91))
          fail($sformatf("IN_CAPTURED %0d in cycle T0+%0d", polled[c][StInCaptured], c - t));
      end
    end
    at_cycle(t + 95);
    if (slots[i].dropped) begin
      // the report of the spy event comes at T0+L here
      if (timing == 0) fail("scenario error, dropped spy frame without status timing");
      poll_status(t + Lat - 1 + timing, t + Lat + 2 + timing);
      foreach (polled[c]) begin
        if (polled[c][StOutDropped] !== (c >= t + Lat + 1) ||
            polled[c][StArmed] !== (c < t + Lat + 1))
          fail($sformatf("SPY_STATUS %h in cycle T0+L+%0d", polled[c], c - t - Lat));
      end
      expect_status(32'h14, "dropped frame");
      command(ReadOut, Slverr);
      command(Disarm, Okay);
      expect_status(32'h14, "dropped frame after DISARM");
      drops++;
    end else begin
      read_buffer(0, i, mode);
      wait_status(StOutCaptured, 1'b1, Lat + 2000);
      expect_status(32'h0C, "both captured");
      read_buffer(1, i, mode);
    end
    read_buffer(0, i, 1);
    captures++;
  endtask

  // Refusals while a readout is running, and the READING and READ_SEL bits.
  task automatic busy_readout(int index);
    logic [63:0] want[$];
    int accepted;
    int packets_before;
    expect_in(slots[index], want);
    ready_mode = 2;
    spy_tready = 1'b0;
    packet.delete();
    packets_before = packets_done;
    write_expect(SpyCtrl, ReadIn, Okay, accepted);
    expect_status(32'h2C, "reading the input buffer");
    command(ReadIn, Slverr);
    command(ReadOut, Slverr);
    command(Arm, Slverr);
    command(Arm | ReadIn, Slverr);
    expect_status(32'h2C, "reading after refusals");
    command(Disarm, Okay);
    while (packets_done == packets_before) @(negedge clk);
    if (packet.size() != want.size()) fail("input packet length after refusals");
    foreach (want[i]) if (packet[i] !== want[i]) fail("input packet after refusals");
    expect_status(32'h0C, "readout ended");
    ready_mode = 0;
  endtask

  // READING runs from the cycle after the command's act cycle to the cycle of the last transfer.
  // SPY_STATUS is read in every third cycle from the act cycle plus phase, and the runs record
  // which of the four edge cycles they saw: the act cycle, the next, the last transfer, the next.
  int reading_edges = 0;

  task automatic reading_window(int phase, int mode);
    int c0;
    int a;
    int packets_before;
    ready_mode = mode;
    packets_before = packets_done;
    polled.delete();
    c0 = cyc + 3;
    fork
      begin
        at_cycle(c0 - 1);
        awaddr  = SpyCtrl;
        wdata   = ReadOut;
        wstrb   = 4'h1;
        awvalid = 1'b1;
        wvalid  = 1'b1;
        @(posedge clk);
        if (!(awready && wready)) fail("READ_OUT not accepted at once");
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        while (!bvalid) @(negedge clk);
        if (bresp !== Okay) fail("READ_OUT refused");
      end
      begin
        a = c0 + phase;
        do begin
          status_at(a);
          a += 3;
        end while (packets_done == packets_before || a <= last_transfer + 2);
      end
    join
    foreach (polled[c]) begin
      if (polled[c][StReading] !== (c > c0 && c <= last_transfer)) begin
        fail($sformatf(
             "READING is %0d in cycle %0d, command acting in %0d, last word in %0d",
             polled[c][StReading],
             c,
             c0,
             last_transfer
             ));
      end
      if (c > c0 && c <= last_transfer && polled[c][StReadSel] !== 1'b1) fail("READ_SEL clear");
      if (c == c0) reading_edges |= 1;
      if (c == c0 + 1) reading_edges |= 2;
      if (c == last_transfer) reading_edges |= 4;
      if (c == last_transfer + 1) reading_edges |= 8;
    end
    ready_mode = 0;
  endtask

  initial begin
    int i;
    int t;
    int accepted;
    logic [31:0] v;
    logic [1:0] resp;
    done = 1'b0;
    void'($urandom(Seed));

    // reset, and the first cycle after it
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    command(ReadIn, Slverr);
    expect_status(32'h0, "after reset");
    read(SpyEvent, v, resp, accepted);
    if (v !== 0) fail("SPY_EVENT not zero after reset");

    traffic_on = 1;
    traffic_start = FirstT0;
    plan_until(FirstT0 + 2 * Period);

    // next event, arm in the middle of a slot, with status timing
    capture_and_read(FirstT0 + 40, 32'h0, 1, 1);
    i = spy_slot(FirstT0 + 40, 32'h0);
    busy_readout(i);
    for (int phase = 0; phase < 3; phase++) reading_window(phase, 0);
    if (reading_edges != 4'hF)
      fail($sformatf("READING edges seen %b of 1111 with the stream always ready", reading_edges));
    reading_window(0, 1);

    // arm in the T0 cycle takes the next slot, arm one cycle earlier takes this one
    t = next_t0 + Period;
    capture_and_read(t, 32'h0, 0, 0);
    t = next_t0 + Period;
    capture_and_read(t - 1, 32'h0, 0, 2);

    // two resync slots are skipped
    t = next_t0;
    plan_resync[t] = 1;
    plan_resync[t+Period] = 1;
    capture_and_read(t - 30, 32'h0, 0, 1);
    if (spy_slot(t - 30, 32'h0) != slot_index(t + 2 * Period)) fail("resync slot not skipped");

    // crossing ID match, three slots after the first one the arm could take
    t = cyc + 20;
    i = spy_slot(t, 32'h0);
    v = 32'h0001_0000 | ((32'(slots[i].bcid) + 27) % 3564);
    capture_and_read(t, v, 0, 1);
    if (slots[spy_slot(t, v)].t0 != slots[i].t0 + 3 * Period) fail("crossing ID match missed");

    // frame dropped by the output FIFO, twice for both sides of the status edges
    plan_until(cyc + Period);
    t = next_t0;
    plan_drop[t] = 1;
    capture_and_read(t - 50, 32'h0, 2, 0);
    plan_until(cyc + Period);
    t = next_t0;
    plan_drop[t] = 1;
    capture_and_read(t - 50, 32'h0, 1, 1);

    // The spy frame waits behind a stalled stream while the next frame is dropped. Only that
    // frame is lost, and the spy frame is captured once the stream moves again.
    t = next_t0 + Period;
    plan_drop[t+Period] = 1;
    arm_at(t - 10, 32'h0);
    i = slot_index(t);
    at_cycle(t + Lat - 20);
    out_hold = 1;
    poll_status(t + Period + Lat - 1, t + Period + Lat + 4);
    foreach (polled[c]) begin
      if (polled[c] !== 32'h07)
        fail($sformatf("SPY_STATUS %h in cycle %0d after a later frame was dropped", polled[c], c));
    end
    out_hold = 0;
    wait_status(StOutCaptured, 1'b1, 2000);
    expect_status(32'h0C, "held spy frame captured");
    read_buffer(0, i, 0);
    read_buffer(1, i, 1);
    captures++;

    // disarm during the input capture, then during the output wait
    t = next_t0 + Period;
    arm_at(t - 10, 32'h0);
    at_cycle(t + 40);
    command(Disarm, Okay);
    expect_status(32'h0, "disarmed during the input capture");
    command(ReadIn, Slverr);
    at_cycle(t + 200);
    expect_status(32'h0, "no capture after disarm");
    t = next_t0 + Period;
    arm_at(t - 10, 32'h0);
    at_cycle(t + 100);
    expect_status(32'h07, "input captured");
    command(Disarm, Okay);
    expect_status(32'h04, "input kept after disarm");
    i = slot_index(t);
    read_buffer(0, i, 1);
    while (cyc < t + Lat + 400) @(negedge clk);
    expect_status(32'h04, "no output capture after disarm");
    command(ReadOut, Slverr);

    // DISARM in the spy event's T0 or a cycle later, or ARM a cycle later, stops the capture and
    // leaves that event in SPY_EVENT
    for (int variant = 0; variant < 3; variant++) begin
      t = next_t0 + Period;
      arm_at(t - 5, 32'h0);
      command_at(variant == 0 ? t : t + 1, variant == 2 ? Arm : Disarm);
      at_cycle(t + 3);
      expect_event(slot_index(t));
      expect_status(variant == 2 ? 32'h01 : 32'h00, "command at the spy event's T0");
      command(Disarm, Okay);
    end

    // re-arm while armed starts over with the next slot
    t = next_t0 + Period;
    arm_at(t - 20, 32'h0);
    at_cycle(t + 60);
    expect_status(32'h03, "triggered");
    capture_and_read(t + 70, 32'h0, 0, 1);

    // reset during a readout
    ready_mode = 2;
    spy_tready = 1'b0;
    i = spy_slot(t + 70, 32'h0);
    write_expect(SpyCtrl, ReadIn, Okay, accepted);
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (spy_tvalid !== 1'b0) fail("spy word in the first cycle after reset");
    command(ReadIn, Slverr);
    expect_status(32'h0, "after the second reset");
    repeat (10) @(negedge clk);
    if (spy_tvalid !== 1'b0) fail("spy word after reset");

    if (drops == 0) fail("no spy frame was dropped");
    $display("[%s spy] %0d captures, %0d dropped frames, %0d words checked, lane kinds %p", Name,
             captures, drops, words_checked, lane_kinds_seen);
    done = 1'b1;
  end

endmodule
