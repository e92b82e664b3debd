// AXI4-Lite register file with shadow settings, commit control, snapshot counters and spy commands.
module cct_csr_spy_regs
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type spy_status_t = struct packed {
      logic read_sel;
      logic reading;
      logic out_dropped;
      logic out_captured;
      logic in_captured;
      logic triggered;
      logic armed;
    },
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    output logic          [NumLanes-1:0] lane_enable_o,
    output logic                         resync_o,
    output cct_settings_t                settings_active_o,
    output cct_settings_t                settings_shadow_o,
    output logic                         commit_pending_o,
    output logic                         bank_o,
    input  logic                         commit_apply_i,
    output logic                         copy_now_o,
    input  logic                         copy_done_i,

    output logic                      tbl_wr_en_o,
    output logic [TableAddrWidth-1:0] tbl_wr_addr_o,
    output logic [              31:0] tbl_wr_data_o,
    output logic [               3:0] tbl_wr_strb_o,
    output logic                      tbl_rd_en_o,
    output logic [TableAddrWidth-1:0] tbl_rd_addr_o,
    input  logic [              31:0] tbl_rd_data_i,

    input logic                                                  locked_i,
    input logic                                                  ever_locked_i,
    input logic                                                  resync_active_i,
    input logic              [PhaseWidth-1:0]                    phase_i,
    input logic              [  NumLanes-1:0][LaneSkewWidth-1:0] lane_skew_i,
    input logic              [  NumLanes-1:0]                    lane_err_i,
    input logic                                                  frame_report_valid_i,
    input cct_frame_report_t                                     frame_report_i,

    // Spy
    output logic        spy_arm_o,
    output logic        spy_disarm_o,
    output logic        spy_read_in_o,
    output logic        spy_read_out_o,
    output logic        spy_match_enable_o,
    output bcid_t       spy_match_bcid_o,
    input  spy_status_t spy_status_i,
    input  seq_t        spy_event_seq_i,
    input  bcid_t       spy_event_bcid_i
);

  // REGISTER MAP
  localparam logic [31:0] IdValue = 32'h4343_5401;
  localparam logic [31:0] BuildValue = {16'(Cfg.latency), 4'h0, 4'(NumLanes), 8'(NumEta)};
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  localparam int unsigned AddrId = 'h0000;
  localparam int unsigned AddrBuild = 'h0004;
  localparam int unsigned AddrCtrl = 'h0008;
  localparam int unsigned AddrStatus = 'h000C;
  localparam int unsigned AddrLaneEnable = 'h0010;
  localparam int unsigned AddrSettings = 'h0020;
  localparam int unsigned AddrLaneSkew = 'h0080;
  localparam int unsigned AddrCounters = 'h0100;
  localparam int unsigned AddrLaneErr = 'h0200;
  localparam int unsigned AddrSpyCtrl = 'h0300;
  localparam int unsigned AddrSpyStatus = 'h0304;
  localparam int unsigned AddrSpyMatch = 'h0308;
  localparam int unsigned AddrSpyEvent = 'h030C;
  localparam int unsigned AddrCal = 'h1000;
  localparam int unsigned AddrMask = 'h2000;

  localparam int unsigned NumSettings = 7;
  localparam int unsigned SpyArm = 0;
  localparam int unsigned SpyDisarm = 1;
  localparam int unsigned SpyReadIn = 2;
  localparam int unsigned SpyReadOut = 3;
  localparam int unsigned MatchEnableBit = 16;
  localparam int unsigned NumFrameCounters = 8;
  localparam int unsigned NumCounters = NumFrameCounters + NumLanes;
  localparam int unsigned CalBytes = 4 * NumSegments * NumEta;
  localparam int unsigned MaskBytes = 8 * NumPhi;

  // Address map order
  typedef enum int unsigned {
    CntEvents,
    CntDropped,
    CntUnconverged,
    CntSeedOverflow,
    CntFarDrop,
    CntResync,
    CntClusters,
    CntJets
  } frame_counter_e;

  typedef enum logic [3:0] {
    RegNone,
    RegId,
    RegBuild,
    RegCtrl,
    RegStatus,
    RegLaneEnable,
    RegSetting,
    RegLaneSkew,
    RegCounter,
    RegCal,
    RegMask,
    RegSpyCtrl,
    RegSpyStatus,
    RegSpyMatch,
    RegSpyEvent
  } reg_kind_e;

  typedef struct packed {
    reg_kind_e  kind;
    logic [4:0] index;
    logic       high;   // upper word of a counter
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [15:0] addr);
    int unsigned a;
    reg_sel_t    sel;
    a   = 32'(addr);
    sel = '{kind: RegNone, index: '0, high: 1'b0};
    if (addr[1:0] == 2'b00) begin
      if (a == AddrId) begin
        sel.kind = RegId;
      end else if (a == AddrBuild) begin
        sel.kind = RegBuild;
      end else if (a == AddrCtrl) begin
        sel.kind = RegCtrl;
      end else if (a == AddrStatus) begin
        sel.kind = RegStatus;
      end else if (a == AddrLaneEnable) begin
        sel.kind = RegLaneEnable;
      end else if (a >= AddrSettings && a < AddrSettings + 4 * NumSettings) begin
        sel.kind  = RegSetting;
        sel.index = 5'((a - AddrSettings) >> 2);
      end else if (a >= AddrLaneSkew && a < AddrLaneSkew + 4 * NumLanes) begin
        sel.kind  = RegLaneSkew;
        sel.index = 5'((a - AddrLaneSkew) >> 2);
      end else if (a >= AddrCounters && a < AddrCounters + 8 * NumFrameCounters) begin
        sel.kind  = RegCounter;
        sel.index = 5'((a - AddrCounters) >> 3);
        sel.high  = addr[2];
      end else if (a >= AddrLaneErr && a < AddrLaneErr + 8 * NumLanes) begin
        sel.kind  = RegCounter;
        sel.index = 5'(NumFrameCounters + ((a - AddrLaneErr) >> 3));
        sel.high  = addr[2];
      end else if (a == AddrSpyCtrl) begin
        sel.kind = RegSpyCtrl;
      end else if (a == AddrSpyStatus) begin
        sel.kind = RegSpyStatus;
      end else if (a == AddrSpyMatch) begin
        sel.kind = RegSpyMatch;
      end else if (a == AddrSpyEvent) begin
        sel.kind = RegSpyEvent;
      end else if (a >= AddrCal && a < AddrCal + CalBytes) begin
        sel.kind = RegCal;
      end else if (a >= AddrMask && a < AddrMask + MaskBytes) begin
        sel.kind = RegMask;
      end
    end
    return sel;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] setting_word(cct_settings_t settings, logic [4:0] index);
    unique case (index)
      5'd0: return 32'(settings.seed_thr);
      5'd1: return 32'(settings.nbr_thr);
      5'd2: return 32'(settings.pu_cut);
      5'd3: return 32'(settings.jet_thr);
      5'd4: return 32'(settings.ht_thr);
      5'd5: return 32'(settings.bcid_step);
      5'd6: return 32'(settings.orbit_len);
      default: return '0;
    endcase
  endfunction

  function automatic cct_settings_t setting_write(cct_settings_t settings, logic [4:0] index,
                                                  logic [31:0] data, logic [3:0] strb);
    cct_settings_t next;
    logic [15:0] word;  // widest setting
    next = settings;
    word = 16'(merge(setting_word(settings, index), data, strb));
    unique case (index)
      5'd0: next.seed_thr = et_t'(word);
      5'd1: next.nbr_thr = et_t'(word);
      5'd2: next.pu_cut = et_t'(word);
      5'd3: next.jet_thr = word;
      5'd4: next.ht_thr = word;
      5'd5: next.bcid_step = bcid_t'(word);
      5'd6: next.orbit_len = bcid_t'(word);
      default: ;
    endcase
    return next;
  endfunction

  // WRITE CHANNELS
  // Each channel handshake loads its half of the write stage, and the write acts from the stage
  // in the next cycle. The readies are taken from flops only, because AXI allows no path from an
  // input to an output of the interface.
  logic                          open_q;  // out of reset since an edge
  logic                          aw_held_q;
  logic                          w_held_q;
  logic                          wr_act_q;
  logic     [TableAddrWidth-1:0] wr_table_addr_q;
  reg_sel_t                      wr_sel_q;
  logic     [              31:0] wdata_q;
  logic     [               3:0] wstrb_q;
  logic                          bvalid_q;
  logic     [               1:0] bresp_q;
  logic                          wr_busy;
  logic                          aw_ready;
  logic                          w_ready;
  logic                          aw_fire;
  logic                          w_fire;
  logic                          wr_fire;
  logic                          wr_shadow;
  logic                          cmd_commit;
  logic                          cmd_resync;
  logic                          cmd_snapshot;
  logic                          wr_error;
  logic                          wr_ok;
  logic                          pending_q;
  logic     [               3:0] spy_cmd;
  logic                          spy_several;
  logic                          spy_refused;

  // Every fire term is taken from a ready that is low in reset, so no write, command or table
  // enable fires in reset even when the master holds its valids. The readies open one edge after
  // the reset ends, from open_q, so that no gate uses the reset tree as logic.
  assign wr_busy = wr_act_q || bvalid_q;
  assign aw_ready = open_q && !aw_held_q && !wr_busy;
  assign w_ready = open_q && !w_held_q && !wr_busy;
  assign s_axil_awready_o = aw_ready;
  assign s_axil_wready_o = w_ready;
  assign aw_fire = s_axil_awvalid_i && aw_ready;
  assign w_fire = s_axil_wvalid_i && w_ready;
  assign wr_fire = (aw_fire || aw_held_q) && (w_fire || w_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      wr_act_q  <= 1'b0;
    end else begin
      open_q    <= 1'b1;
      aw_held_q <= (aw_held_q || aw_fire) && !wr_fire;
      w_held_q  <= (w_held_q || w_fire) && !wr_fire;
      wr_act_q  <= wr_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      wr_table_addr_q <= s_axil_awaddr_i[TableAddrWidth+1:2];
      wr_sel_q <= decode(s_axil_awaddr_i);
    end
    if (w_fire) begin
      wdata_q <= s_axil_wdata_i;
      wstrb_q <= s_axil_wstrb_i;
    end
  end

  // ACT CYCLE
  assign wr_shadow = wr_sel_q.kind inside {RegSetting, RegCal, RegMask};
  assign cmd_commit = wr_sel_q.kind == RegCtrl && wstrb_q[0] && wdata_q[0];
  assign cmd_resync = wr_sel_q.kind == RegCtrl && wstrb_q[0] && wdata_q[1];
  assign cmd_snapshot = wr_sel_q.kind == RegCtrl && wstrb_q[0] && wdata_q[2];

  // Spy commands, one per write
  assign spy_cmd = (wr_sel_q.kind == RegSpyCtrl && wstrb_q[0]) ? wdata_q[3:0] : 4'b0000;
  assign spy_several = (spy_cmd & (spy_cmd - 4'd1)) != 4'b0000;
  assign spy_refused = spy_several ||
      (spy_status_i.reading && (spy_cmd[SpyArm] || spy_cmd[SpyReadIn] || spy_cmd[SpyReadOut])) ||
      (spy_cmd[SpyReadIn] && !spy_status_i.in_captured) ||
      (spy_cmd[SpyReadOut] && !spy_status_i.out_captured);

  assign wr_error = wr_sel_q.kind == RegNone || (pending_q && (wr_shadow || cmd_commit)) ||
      spy_refused;
  assign wr_ok = wr_act_q && !wr_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else if (wr_act_q) begin
      bvalid_q <= 1'b1;
      bresp_q  <= wr_error ? RespSlverr : RespOkay;
    end else if (s_axil_bready_i) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  // TABLE WINDOWS
  assign tbl_wr_en_o = wr_ok && wr_sel_q.kind inside {RegCal, RegMask};
  assign tbl_wr_addr_o = wr_table_addr_q;
  assign tbl_wr_data_o = wdata_q;
  assign tbl_wr_strb_o = wstrb_q;

  // SETTINGS AND COMMIT
  // An immediate commit (before the first lock) is hidden from the ingest, so that a lock
  // in the few cycles before copy_done cannot apply it a second time.
  cct_settings_t                shadow_q;
  cct_settings_t                active_q;
  logic          [NumLanes-1:0] lane_enable_q;
  logic                         immediate_q;
  logic                         applied_q;
  logic                         bank_q;
  logic                         copy_now_q;
  logic                         resync_q;
  logic                         apply;

  assign apply = commit_apply_i && pending_q && !immediate_q && !applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q      <= SettingsReset;
      active_q      <= SettingsReset;
      lane_enable_q <= '1;
      pending_q     <= 1'b0;
      immediate_q   <= 1'b0;
      applied_q     <= 1'b0;
      bank_q        <= 1'b0;
      copy_now_q    <= 1'b0;
      resync_q      <= 1'b0;
    end else begin
      copy_now_q <= 1'b0;
      resync_q   <= wr_ok && cmd_resync;

      if (wr_ok && wr_sel_q.kind == RegSetting) begin
        shadow_q <= setting_write(shadow_q, wr_sel_q.index, wdata_q, wstrb_q);
      end
      if (wr_ok && wr_sel_q.kind == RegLaneEnable) begin
        lane_enable_q <= NumLanes'(merge(32'(lane_enable_q), wdata_q, wstrb_q));
      end

      if (wr_ok && cmd_commit) begin
        pending_q   <= 1'b1;
        immediate_q <= !ever_locked_i;
        applied_q   <= 1'b0;
        if (!ever_locked_i) begin
          active_q   <= shadow_q;
          copy_now_q <= 1'b1;
        end
      end else if (apply) begin
        active_q  <= shadow_q;
        bank_q    <= !bank_q;
        applied_q <= 1'b1;
      end else if (copy_done_i && pending_q && (immediate_q || applied_q)) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign lane_enable_o     = lane_enable_q;
  assign resync_o          = resync_q;
  assign settings_active_o = active_q;
  assign settings_shadow_o = shadow_q;
  assign commit_pending_o  = pending_q && !immediate_q && !applied_q;
  assign bank_o            = bank_q;
  assign copy_now_o        = copy_now_q;

  // SPY REGISTERS
  logic  match_enable_q;
  bcid_t match_bcid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_enable_q <= 1'b0;
      match_bcid_q   <= '0;
    end else if (wr_ok && wr_sel_q.kind == RegSpyMatch) begin
      if (wstrb_q[0]) begin
        match_bcid_q[7:0] <= wdata_q[7:0];
      end
      if (wstrb_q[1]) begin
        match_bcid_q[BcidWidth-1:8] <= wdata_q[BcidWidth-1:8];
      end
      if (wstrb_q[2]) begin
        match_enable_q <= wdata_q[MatchEnableBit];
      end
    end
  end

  assign spy_arm_o          = wr_ok && spy_cmd[SpyArm];
  assign spy_disarm_o       = wr_ok && spy_cmd[SpyDisarm];
  assign spy_read_in_o      = wr_ok && spy_cmd[SpyReadIn];
  assign spy_read_out_o     = wr_ok && spy_cmd[SpyReadOut];
  assign spy_match_enable_o = match_enable_q;
  assign spy_match_bcid_o   = match_bcid_q;

  // COUNTERS
  logic [NumCounters-1:0][63:0] count_q;
  logic [NumCounters-1:0][63:0] snap_q;
  logic [NumCounters-1:0][ 6:0] increment;

  always_comb begin
    increment = '0;
    if (frame_report_valid_i) begin
      increment[CntEvents]       = 7'd1;
      increment[CntDropped]      = 7'(frame_report_i.dropped);
      increment[CntUnconverged]  = 7'(frame_report_i.flags.unconverged);
      increment[CntSeedOverflow] = 7'(frame_report_i.flags.seed_overflow);
      increment[CntFarDrop]      = 7'(frame_report_i.flags.far_drop);
      increment[CntResync]       = 7'(frame_report_i.resync);
      increment[CntClusters]     = frame_report_i.clusters;
      increment[CntJets]         = 7'(frame_report_i.jets);
    end
    for (int k = 0; k < NumLanes; k++) begin
      increment[NumFrameCounters+k] = 7'(lane_err_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      snap_q  <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        count_q[i] <= count_q[i] + 64'(increment[i]);
      end
      if (wr_ok && cmd_snapshot) begin
        snap_q <= count_q;
      end
    end
  end

  // READ CHANNEL
  logic                          ar_fire;
  logic                          rd_act_q;
  logic     [TableAddrWidth-1:0] rd_table_addr_q;
  reg_sel_t                      rd_sel_q;
  logic     [              31:0] rd_word;
  logic                          rvalid_q;
  logic     [              31:0] rdata_q;
  logic     [               1:0] rresp_q;
  logic                          rd_table_q;

  assign s_axil_arready_o = open_q && !rd_act_q && !rvalid_q;
  assign ar_fire = s_axil_arvalid_i && s_axil_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_act_q <= 1'b0;
    end else begin
      rd_act_q <= ar_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      rd_table_addr_q <= s_axil_araddr_i[TableAddrWidth+1:2];
      rd_sel_q <= decode(s_axil_araddr_i);
    end
  end

  always_comb begin
    rd_word = '0;
    unique case (rd_sel_q.kind)
      RegId: rd_word = IdValue;
      RegBuild: rd_word = BuildValue;
      RegStatus: begin
        rd_word[0]    = locked_i;
        rd_word[1]    = pending_q;
        rd_word[2]    = resync_active_i;
        rd_word[3]    = ever_locked_i;
        rd_word[8+:PhaseWidth] = phase_i;
      end
      RegLaneEnable: rd_word = 32'(lane_enable_q);
      RegSetting: rd_word = setting_word(shadow_q, rd_sel_q.index);
      RegLaneSkew: rd_word = 32'(lane_skew_i[rd_sel_q.index]);
      RegCounter: begin
        rd_word = rd_sel_q.high ? snap_q[rd_sel_q.index][63:32] : snap_q[rd_sel_q.index][31:0];
      end
      RegSpyStatus: rd_word = 32'(spy_status_i);
      RegSpyMatch: begin
        rd_word[BcidWidth-1:0] = match_bcid_q;
        rd_word[MatchEnableBit] = match_enable_q;
      end
      RegSpyEvent: rd_word = {4'h0, spy_event_bcid_i, spy_event_seq_i};
      default: ;
    endcase
  end

  assign tbl_rd_en_o   = rd_act_q && rd_sel_q.kind inside {RegCal, RegMask};
  assign tbl_rd_addr_o = rd_table_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q   <= 1'b0;
      rresp_q    <= RespOkay;
      rd_table_q <= 1'b0;
    end else if (rd_act_q) begin
      rvalid_q   <= 1'b1;
      rresp_q    <= rd_sel_q.kind == RegNone ? RespSlverr : RespOkay;
      rd_table_q <= rd_sel_q.kind inside {RegCal, RegMask};
    end else if (s_axil_rready_i) begin
      rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_act_q) begin
      rdata_q <= rd_word;
    end
  end

  // The table word arrives from the calibration unit one cycle after the request and holds
  // until its next read, which cannot come before this response is taken.
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rd_table_q ? tbl_rd_data_i : rdata_q;

  // UNUSED BITS
  logic unused_bits;

  assign unused_bits = ^{frame_report_i.flags.lane_fail, frame_report_i.flags.sat, wr_sel_q.high};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  // The reset-time checks start at the second edge of a reset, because a simulator that starts
  // the synchronized reset low sees no edge on it and the flops keep their start-up state until
  // the first clock edge.
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !s_axil_awready_o && !s_axil_wready_o &&
                   !s_axil_arready_o)
  else $error("transfer accepted during reset");
  assert property (@(posedge clk_i) !rst_ni ##1 rst_ni |-> !s_axil_awready_o && !s_axil_wready_o &&
                   !s_axil_arready_o)
  else $error("transfer accepted in the first cycle after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ))
  else $error("write response dropped before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable(
      s_axil_rdata_o
  ) && $stable(
      s_axil_rresp_o
  ))
  else $error("read response changed before it was taken");

  // The readies are low while an access acts and while its response waits, including the cycle in
  // which the response is taken, whatever the valids and BREADY or RREADY do. They are high when
  // the port is idle, again whatever the inputs.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_held_q || wr_act_q || s_axil_bvalid_o) |-> !s_axil_awready_o)
  else $error("awready high while its write is under way");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (w_held_q || wr_act_q || s_axil_bvalid_o) |-> !s_axil_wready_o)
  else $error("wready high while its write is under way");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_act_q || s_axil_rvalid_o) |-> !s_axil_arready_o)
  else $error("arready high while its read is under way");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && !aw_held_q && !wr_act_q && !s_axil_bvalid_o |-> s_axil_awready_o)
  else $error("awready low on an idle write port");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && !w_held_q && !wr_act_q && !s_axil_bvalid_o |-> s_axil_wready_o)
  else $error("wready low on an idle write port");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && !rd_act_q && !s_axil_rvalid_o |-> s_axil_arready_o)
  else $error("arready low on an idle read port");

  // Acceptance, act cycle, response
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |=> wr_act_q ##1 s_axil_bvalid_o)
  else $error("write response not two cycles after acceptance");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |=> rd_act_q ##1 s_axil_rvalid_o)
  else $error("read response not two cycles after acceptance");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tbl_wr_en_o || spy_arm_o || spy_disarm_o || spy_read_in_o || spy_read_out_o) |-> wr_act_q)
  else $error("table write or spy command outside a write's act cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_rd_en_o |-> rd_act_q)
  else $error("table read outside a read's act cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {spy_arm_o, spy_disarm_o, spy_read_in_o, spy_read_out_o}
  ))
  else $error("two spy commands in one write");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (spy_arm_o || spy_read_in_o || spy_read_out_o) |-> !spy_status_i.reading)
  else $error("spy command passed during a readout");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spy_read_in_o |-> spy_status_i.in_captured)
  else $error("input spy buffer read before its capture ended");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spy_read_out_o |-> spy_status_i.out_captured)
  else $error("output spy buffer read before its capture ended");

  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_now_o |-> ##[1:3] !pending_q)
  else $error("immediate commit still pending four cycles after its act cycle");

  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !(aw_fire || w_fire || wr_fire ||
                   wr_ok || ar_fire || tbl_wr_en_o || tbl_rd_en_o || (wr_ok && (cmd_commit ||
                   cmd_resync || cmd_snapshot)) || spy_arm_o || spy_disarm_o || spy_read_in_o ||
                   spy_read_out_o))
  else $error("write, read, table or command enable in reset");
`endif

endmodule
