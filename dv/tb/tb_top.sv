`ifdef CCT_SMALL
`define TB_DUT cct_top_small
`define TB_CFG cct_pkg::CfgSmall
`define TB_BUILD "small"
`else
`define TB_DUT cct_top_large
`define TB_CFG cct_pkg::CfgLarge
`define TB_BUILD "large"
`endif

module tb_top;
  import tb_pkg::*;

  localparam cct_pkg::cct_cfg_t Cfg = `TB_CFG;
  localparam int NumLanes = Cfg.num_lanes;
  localparam int NumEta = Cfg.num_eta;
  localparam longint Latency = longint'(Cfg.latency);
  localparam longint SlotCycles = longint'(Cfg.slot_cycles);
  localparam longint Lookahead = 160;  // cycles of stimulus loaded ahead of the drivers
  localparam longint EndMargin = 1000;

  // CLOCK AND CYCLE COUNT
  logic   clk = 1'b0;
  longint cycle = 0;  // index of the rising edge being sampled
  logic   check_enable;
  logic   in_reset;
  logic   stim_ready = 1'b0;  // first records loaded, drivers may start

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Checks skip edge 0, where outputs may still show the random initial state.
  assign check_enable = (cycle >= 1);

  // DUT
  // rst_n starts high so that its fall at time 0 applies the asynchronous reset before the first
  // edge, as the level-sensitive reset does in silicon.
  logic                      rst_n = 1'b1;
  logic [NumLanes-1:0][63:0] lane_data;
  logic [NumLanes-1:0]       lane_valid;
  logic [NumLanes-1:0]       lane_start;
  logic [       127:0]       out_tdata;
  logic                      out_tvalid;
  logic                      out_tready;
  logic                      out_tlast;
  logic [        63:0]       spy_tdata;
  logic                      spy_tvalid;
  logic                      spy_tready;
  logic                      spy_tlast;
  logic [        15:0]       awaddr;
  logic                      awvalid;
  logic                      awready;
  logic [        31:0]       wdata;
  logic [         3:0]       wstrb;
  logic                      wvalid;
  logic                      wready;
  logic [         1:0]       bresp;
  logic                      bvalid;
  logic                      bready;
  logic [        15:0]       araddr;
  logic                      arvalid;
  logic                      arready;
  logic [        31:0]       rdata;
  logic [         1:0]       rresp;
  logic                      rvalid;
  logic                      rready;

  `TB_DUT u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_data_i   (lane_data),
      .lane_valid_i  (lane_valid),
      .lane_start_i  (lane_start),
      .out_tdata_o   (out_tdata),
      .out_tvalid_o  (out_tvalid),
      .out_tready_i  (out_tready),
      .out_tlast_o   (out_tlast),
      .spy_tdata_o   (spy_tdata),
      .spy_tvalid_o  (spy_tvalid),
      .spy_tready_i  (spy_tready),
      .spy_tlast_o   (spy_tlast),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready)
  );

  // BUS-FUNCTIONAL MODELS
  tb_lane_bfm #(
      .NumLanes(NumLanes)
  ) u_lanes (
      .clk       (clk),
      .cycle     (cycle),
      .stim_ready(stim_ready),
      .lane_data (lane_data),
      .lane_valid(lane_valid),
      .lane_start(lane_start)
  );

  tb_axil_master u_axil (
      .clk         (clk),
      .cycle       (cycle),
      .check_enable(check_enable),
      .in_reset    (in_reset),
      .stim_ready  (stim_ready),
      .awaddr      (awaddr),
      .awvalid     (awvalid),
      .awready     (awready),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wvalid      (wvalid),
      .wready      (wready),
      .bresp       (bresp),
      .bvalid      (bvalid),
      .bready      (bready),
      .araddr      (araddr),
      .arvalid     (arvalid),
      .arready     (arready),
      .rdata       (rdata),
      .rresp       (rresp),
      .rvalid      (rvalid),
      .rready      (rready)
  );

  // PROTOCOL MONITOR
  // Port signals only, so it stays independent of the stimulus plan.
  tb_axil_monitor u_axil_monitor (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (awaddr),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wvalid (wvalid),
      .wready (wready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arvalid(arvalid),
      .arready(arready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rvalid (rvalid),
      .rready (rready)
  );

  tb_stream_sink u_sink (
      .clk         (clk),
      .cycle       (cycle),
      .check_enable(check_enable),
      .in_reset    (in_reset),
      .stim_ready  (stim_ready),
      .tdata       (out_tdata),
      .tvalid      (out_tvalid),
      .tready      (out_tready),
      .tlast       (out_tlast)
  );

  tb_spy_sink #(
      .NumLanes(NumLanes)
  ) u_spy (
      .clk         (clk),
      .cycle       (cycle),
      .check_enable(check_enable),
      .in_reset    (in_reset),
      .stim_ready  (stim_ready),
      .tdata       (spy_tdata),
      .tvalid      (spy_tvalid),
      .tready      (spy_tready),
      .tlast       (spy_tlast),
      .lane_data   (lane_data),
      .lane_valid  (lane_valid)
  );

  tb_scoreboard #(
      .Latency   (Latency),
      .SlotCycles(SlotCycles),
      .BuildName (`TB_BUILD)
  ) u_scoreboard (
      .clk         (clk),
      .cycle       (cycle),
      .check_enable(check_enable),
      .in_reset    (in_reset),
      .tdata       (out_tdata),
      .tvalid      (out_tvalid),
      .tready      (out_tready)
  );

  // RESET DRIVER
  typedef struct packed {
    longint at;
    longint length;
  } reset_t;

  reset_t resets[$];

  longint reset_until = 0;
  logic rst_n_last = 1'b0;  // rst_n at the previous edge
  logic rst_n_before = 1'b0;  // rst_n at the edge before that

  task automatic drive_reset(input longint at);
    while (resets.size() > 0 && resets[0].at <= at) begin
      if (resets[0].at < at)
        fail($sformatf("reset at cycle %0d was not applied in time", resets[0].at));
      if (resets[0].at + resets[0].length > reset_until)
        reset_until = resets[0].at + resets[0].length;
      void'(resets.pop_front());
    end
    rst_n <= !(at < reset_until);
  endtask

  // The internal reset lasts two edges beyond the last edge that samples rst_n low.
  assign in_reset = !rst_n || !rst_n_last || !rst_n_before;

  // STIMULUS FILE
  string  stim_path;
  int     stim_fd;
  int     stim_line = 0;
  string  stim_text;
  string  tokens                [$];
  bit     record_pending = 1'b0;
  longint record_key;
  longint record_first;
  longint last_key = 0;
  longint end_cycle = -1;
  longint slots = 0;

  function automatic string where();
    return $sformatf("%s line %0d", stim_path, stim_line);
  endfunction

  function automatic void bad_line();
    fail($sformatf("%s cannot be read: \"%s\"", where(), stim_text));
  endfunction

  function automatic bit read_line();
    string line;
    forever begin
      if ($fgets(line, stim_fd) == 0) break;
      stim_line++;
      stim_text = strip(line);
      if (stim_text.len() == 0 || stim_text[0] == "#") continue;
      split(stim_text, tokens);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void accept(input bit got_line);
    longint key;
    record_pending = got_line;
    if (!got_line) begin
      if (end_cycle < 0) fail($sformatf("%s ends without an E record", stim_path));
      return;
    end
    if (end_cycle >= 0) fail($sformatf("%s: record after the E record", where()));
    if (tokens[0] == "T" || tokens[0] == "K") begin
      fail($sformatf("%s: %s line outside a slot", where(), tokens[0]));
    end
    if (!(tokens[0] == "S" || tokens[0] == "W" || tokens[0] == "R" || tokens[0] == "B" ||
          tokens[0] == "Y" || tokens[0] == "D" || tokens[0] == "X" || tokens[0] == "E")) begin
      bad_line();
    end
    if (tokens.size() < 2 || !parse_dec(tokens[1], key) || key < 0) bad_line();
    record_key   = key;
    record_first = first_shown(key);
    if (record_first < 0) fail($sformatf("%s: access presented before cycle 0", where()));
    if (record_first < last_key) begin
      fail($sformatf(
           "%s: cycle %0d comes after cycle %0d, records must be sorted",
           where(),
           record_first,
           last_key
           ));
    end
    last_key = record_first;
  endfunction

  // An access is filed under the first cycle in which one of its channels is presented, so that
  // the lookahead covers any distance between its two write channels or any early start
  function automatic longint first_shown(input longint key);
    longint lead = 0;
    longint early = 0;
    if (tokens[0] == "W" && tokens.size() >= 8) begin
      if (!parse_dec(tokens[6], lead)) bad_line();
      if (tokens.size() == 9 && !parse_dec(tokens[8], early)) bad_line();
      if (lead < 0) lead = -lead;
    end else if (tokens[0] == "R" && tokens.size() == 7) begin
      if (!parse_dec(tokens[6], early)) bad_line();
    end else if (tokens[0] != "W" && tokens[0] != "R") begin
      return key;
    end
    return key - 1 - lead - early;
  endfunction

  function automatic logic [127:0] hex_field(input int index, input int width);
    logic [127:0] value;
    if (!parse_hex(tokens[index], width, value)) bad_line();
    return value;
  endfunction

  function automatic logic [127:0] hex_value(input string text, input int width);
    logic [127:0] value;
    if (!parse_hex(text, width, value)) bad_line();
    return value;
  endfunction

  function automatic longint dec_field(input int index);
    longint value;
    if (!parse_dec(tokens[index], value)) bad_line();
    return value;
  endfunction

  function automatic void load_slot();
    logic [15:0] towers[NumEta];
    bit changes_started;
    bit got_line;
    longint lane, skew, mode, arg;

    if (tokens.size() != 3) bad_line();
    u_lanes.begin_slot(record_key, 12'(hex_field(2, 12)), where());
    slots++;
    changes_started = 1'b0;
    forever begin
      got_line = read_line();
      if (!got_line || !(tokens[0] == "T" || tokens[0] == "K")) break;
      if (tokens[0] == "T") begin
        if (tokens.size() != 2 + NumEta || changes_started) bad_line();
        for (int eta = 0; eta < NumEta; eta++) towers[eta] = 16'(hex_field(2 + eta, 16));
        if (dec_field(1) < 0 || dec_field(1) >= longint'(NumRows)) bad_line();
        u_lanes.set_row(int'(dec_field(1)), towers, where());
      end else begin
        if (tokens.size() != 5) bad_line();
        changes_started = 1'b1;
        lane = dec_field(1);
        skew = dec_field(2);
        mode = dec_field(3);
        if (lane < 0 || lane > 255 || skew < 0 || skew > 255 || mode < 0 || mode > 255) bad_line();
        if (mode == 1 || mode == 3) arg = longint'(hex_field(4, 32));
        else arg = dec_field(4);
        u_lanes.set_change(int'(lane), int'(skew), int'(mode), arg, where());
      end
    end
    u_lanes.end_slot();
    accept(got_line);
  endfunction

  function automatic void load(input longint limit);
    longint value;
    longint lead;
    longint stall;
    longint early;
    logic [31:0] mask;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    bit paired;
    bit cut;
    while (record_pending && record_first <= limit) begin
      case (tokens[0])
        "S": load_slot();
        "X": begin
          if (tokens.size() != 3 || dec_field(2) < 1) bad_line();
          resets.push_back('{at: record_key, length: dec_field(2)});
          accept(read_line());
        end
        "W": begin
          if (!(tokens.size() inside {6, 8, 9})) bad_line();
          paired = tokens[5] == "p";
          cut    = tokens[5] == "c";
          value  = (paired || cut) ? 0 : dec_field(5);
          if (value < 0 || value > 3) bad_line();
          address = 16'(hex_field(2, 16));
          data = 32'(hex_field(3, 32));
          strobe = 4'(hex_field(4, 4));
          lead = (tokens.size() >= 8) ? dec_field(6) : 0;
          stall = (tokens.size() >= 8) ? dec_field(7) : 0;
          early = (tokens.size() == 9) ? dec_field(8) : 0;
          if (stall < 0 || early < 0) bad_line();
          u_axil.add_write(record_key, address, data, strobe, 2'(value), paired, cut, lead, stall,
                           early, stim_line);
          accept(read_line());
        end
        "R": begin
          if (!(tokens.size() inside {5, 6, 7})) bad_line();
          cut   = tokens[4] == "c";
          value = cut ? 0 : dec_field(4);
          if (value < 0 || value > 3) bad_line();
          address = 16'(hex_field(2, 16));
          mask = 32'hFFFFFFFF;
          if (tokens[3] == "x") begin
            data = 32'h0;
            mask = 32'h0;
          end else if (tokens[3].len() == 17 && tokens[3][8] == "/") begin
            data = 32'(hex_value(tokens[3].substr(0, 7), 32));
            mask = 32'(hex_value(tokens[3].substr(9, 16), 32));
          end else begin
            data = 32'(hex_field(3, 32));
          end
          stall = (tokens.size() >= 6) ? dec_field(5) : 0;
          early = (tokens.size() == 7) ? dec_field(6) : 0;
          if (stall < 0 || early < 0) bad_line();
          u_axil.add_read(record_key, address, data, mask, 2'(value), cut, stall, early,
                          stim_line);
          accept(read_line());
        end
        "B": begin
          if (tokens.size() != 3) bad_line();
          u_sink.add_block(record_key, dec_field(2), stim_line);
          accept(read_line());
        end
        "D": begin
          if (tokens.size() != 4) bad_line();
          deposits.push_back('{at: record_key, name: tokens[2], value: 64'(hex_field(3, 64)),
                             line: stim_line});
          accept(read_line());
        end
        "Y": begin
          if (tokens.size() != 3) bad_line();
          u_spy.add_block(record_key, dec_field(2), stim_line);
          accept(read_line());
        end
        "E": begin
          if (tokens.size() != 2) bad_line();
          end_cycle = record_key;
          accept(read_line());
        end
        default: bad_line();
      endcase
    end
  endfunction

  // START
  string  target = "none";
  string  case_name = "none";
  longint min_frames = 0;
  longint min_exact = 0;

  initial begin
    longint file_eta;
    longint file_lanes;

    if (!$value$plusargs("stim=%s", stim_path)) fail("no +stim=<file> given");
    void'($value$plusargs("target=%s", target));
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("min_frames=%d", min_frames));
    void'($value$plusargs("min_exact=%d", min_exact));
    $display("build %s: %0d eta rings, %0d lanes, L = %0d", `TB_BUILD, NumEta, NumLanes, Latency);

    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) fail($sformatf("cannot open stimulus file %s", stim_path));
    if (!read_line()) fail($sformatf("%s is empty", stim_path));
    if (tokens.size() != 3 || tokens[0] != "N") begin
      fail($sformatf("%s does not begin with an N record", stim_path));
    end
    file_eta   = dec_field(1);
    file_lanes = dec_field(2);
    if (file_eta != longint'(NumEta) || file_lanes != longint'(NumLanes)) begin
      fail($sformatf(
           "%s is for %0d eta rings and %0d lanes, the %s build has %0d and %0d",
           stim_path,
           file_eta,
           file_lanes,
           `TB_BUILD,
           NumEta,
           NumLanes
           ));
    end
    accept(read_line());
    load(Lookahead);
    stim_ready = 1'b1;
    drive_reset(0);

    forever begin
      @(posedge clk);
      load(cycle + Lookahead);
      drive_reset(cycle + 1);
      rst_n_last   <= rst_n;
      rst_n_before <= rst_n_last;
    end
  end

  // COUNTER START VALUES
  // A D record writes a live counter of the DUT in the second half of the cycle before its edge,
  // so the counter counts on from that value. Only the testbench does this.
  typedef struct {
    longint at;
    string name;
    logic [63:0] value;
    int line;
  } deposit_t;

  deposit_t deposits[$];
  longint deposits_done = 0;

`ifndef CCT_GATE
  // Values of the forces below, which must be static
  cct_pkg::seq_t                        deposit_seq;
  logic          [8+NumLanes-1:0][63:0] deposit_counts;  // eight frame counters, then the lanes
`endif

  // The counters belong to an always_ff of their unit, which no other process may assign, so a
  // deposit forces the whole variable and releases it at once. A released variable keeps the
  // forced value until its unit assigns it again.
  function automatic void deposit(input deposit_t d);
    int lane;
`ifdef CCT_GATE
    // A synthesized netlist has no counter registers by these names.
    fail($sformatf("stim line %0d: counter deposits need the RTL, not a netlist", d.line));
`else
    if (d.name == "event") begin
      deposit_seq = d.value[15:0];
      force tb_top.u_dut.u_top.u_ingest.seq_q = deposit_seq;
      release tb_top.u_dut.u_top.u_ingest.seq_q;
    end else begin
      deposit_counts = tb_top.u_dut.u_top.u_csr_spy.u_regs.count_q;
      if (d.name.len() > 4 && d.name.substr(0, 3) == "lane") begin
        lane = d.name.substr(4, d.name.len() - 1).atoi();
        if (lane < 0 || lane >= NumLanes)
          fail($sformatf("stim line %0d: no lane %0d", d.line, lane));
        deposit_counts[8+lane] = d.value;
      end else begin
        case (d.name)
          "events": deposit_counts[0] = d.value;
          "dropped": deposit_counts[1] = d.value;
          "unconverged": deposit_counts[2] = d.value;
          "seed_overflow": deposit_counts[3] = d.value;
          "far_drop": deposit_counts[4] = d.value;
          "resync": deposit_counts[5] = d.value;
          "clusters": deposit_counts[6] = d.value;
          "jets": deposit_counts[7] = d.value;
          default: fail($sformatf("stim line %0d: unknown counter %s", d.line, d.name));
        endcase
      end
      force tb_top.u_dut.u_top.u_csr_spy.u_regs.count_q = deposit_counts;
      release tb_top.u_dut.u_top.u_csr_spy.u_regs.count_q;
    end
`endif
    deposits_done++;
  endfunction

  always @(negedge clk) begin
    while (deposits.size() > 0 && deposits[0].at <= cycle + 1) begin
      if (deposits[0].at < cycle + 1)
        fail($sformatf("deposit at cycle %0d missed", deposits[0].at));
      deposit(deposits.pop_front());
    end
  end

  // RESET CHECKS
  always @(posedge clk) begin
    if (check_enable && in_reset &&
        (awready || wready || arready || bvalid || rvalid || out_tvalid || spy_tvalid)) begin
      fail($sformatf(
           "%s at cycle %0d (awready %0d wready %0d arready %0d bvalid %0d rvalid %0d out %0d spy %0d)",
           "handshake active during reset",
           cycle,
           awready,
           wready,
           arready,
           bvalid,
           rvalid,
           out_tvalid,
           spy_tvalid
           ));
    end
  end

  // END OF TEST
  always @(negedge clk) begin
    if (end_cycle >= 0 && cycle == end_cycle + 1) begin
      u_axil.finish();
      u_axil_monitor.finish();
      u_spy.finish();
      u_scoreboard.finish(target, case_name, slots, min_frames, min_exact);
      $display("stimulus: %0d slots, %0d lane frame sets built, TREADY low in %0d cycles", slots,
               u_lanes.frames_built, u_sink.blocked_cycles);
      if (deposits_done > 0) $display("counter start values deposited: %0d", deposits_done);
      $display("TEST PASSED");
      $finish;
    end
  end

  // WATCHDOG
  always @(negedge clk) begin
    if (end_cycle >= 0 && cycle > end_cycle + EndMargin) begin
      fail($sformatf(
           "watchdog: simulation at cycle %0d, more than %0d cycles past E at %0d",
           cycle,
           EndMargin,
           end_cycle
           ));
    end
  end

endmodule
