`include "unit_check.svh"

// Front-end bench for one build: registers, calibration and pile-up against a behavioural model.
module tb_front_bench
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned Seed = 1,
    parameter string Name = "large"
) (
    input  logic clk,
    output logic done
);

  localparam int NE = Cfg.num_eta;
  localparam int NL = Cfg.num_lanes;
  localparam int NP = NumPhi;
  localparam int NumFrameCnt = 8;
  localparam int NumCnt = NumFrameCnt + NL;
  localparam int CntClusters = 6;
  localparam int CntJets = 7;
  localparam int CntLane0 = NumFrameCnt;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [1:0] AnyResp = 2'b01;  // EXOKAY, never sent by AXI4-Lite, marks no check

  // Register offsets, written from the register table of the specification
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegLaneEnable = 16'h0010;
  localparam logic [15:0] RegSeedThr = 16'h0020;
  localparam logic [15:0] RegNbrThr = 16'h0024;
  localparam logic [15:0] RegPuCut = 16'h0028;
  localparam logic [15:0] RegJetThr = 16'h002C;
  localparam logic [15:0] RegHtThr = 16'h0030;
  localparam int SetWidth[7] = '{13, 13, 13, 16, 16, 12, 12};
  localparam int SetReset[7] = '{40, 8, 16, 200, 120, 9, 3564};






  // ROW TYPES
  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_raw_tower_t [NE-1:0] tower;
  } lane_row_t;

  typedef struct packed {
    logic                first;
    logic                last;
    phi_t                phi;
    cct_tower_t [NE-1:0] tower;
  } cal_row_t;

  typedef struct packed {
    logic                first;
    logic                last;
    phi_t                phi;
    logic [6:0]          index;
    cct_tower_t [NE-1:0] tower;
    cct_tower_t [NE-1:0] raw;
  } replay_row_t;

  // DUT SIGNALS
  logic                                    rst_n = 1'b1;
  logic              [  15:0]              awaddr = '0;
  logic                                    awvalid = 1'b0;
  logic                                    awready;
  logic              [  31:0]              wdata = '0;
  logic              [   3:0]              wstrb = '0;
  logic                                    wvalid = 1'b0;
  logic                                    wready;
  logic              [   1:0]              bresp;
  logic                                    bvalid;
  logic                                    bready = 1'b1;
  logic              [  15:0]              araddr = '0;
  logic                                    arvalid = 1'b0;
  logic                                    arready;
  logic              [  31:0]              rdata;
  logic              [   1:0]              rresp;
  logic                                    rvalid;
  logic                                    rready = 1'b1;

  logic              [NL-1:0]              lane_enable;
  logic                                    resync_cmd;
  cct_settings_t                           settings_active;
  cct_settings_t                           settings_shadow;
  logic                                    commit_pending;
  logic                                    cal_bank;
  logic                                    commit_apply = 1'b0;
  logic                                    copy_now;
  logic                                    copy_done;
  logic                                    tbl_wr_en;
  logic              [  11:0]              tbl_wr_addr;
  logic              [  31:0]              tbl_wr_data;
  logic              [   3:0]              tbl_wr_strb;
  logic                                    tbl_rd_en;
  logic              [  11:0]              tbl_rd_addr;
  logic              [  31:0]              tbl_rd_data;
  logic                                    locked = 1'b0;
  logic                                    ever_locked = 1'b0;
  logic                                    resync_active = 1'b0;
  logic              [   6:0]              phase = '0;
  logic              [NL-1:0][        4:0] lane_skew = '0;
  logic              [NL-1:0]              lane_err = '0;
  logic                                    frame_report_valid = 1'b0;
  cct_frame_report_t                       frame_report = '0;
  logic              [  63:0]              spy_tdata;
  logic                                    spy_tvalid;
  logic                                    spy_tlast;

  logic                                    lane_row_valid = 1'b0;
  lane_row_t                               lane_row = '0;
  cct_tag_t                                lane_row_tag = '0;
  logic                                    lane_fail_valid = 1'b0;
  logic              [NL-1:0]              lane_fail = '0;
  logic                                    cal_valid;
  cal_row_t                                cal_row;
  cct_tag_t                                cal_tag;
  logic                                    replay_valid;
  replay_row_t                             replay_row;
  cct_tag_t                                replay_tag;
  logic                                    density_valid;
  logic              [NE-1:0][EtWidth-1:0] density;
  logic                                    flag_valid;
  cct_flag_report_t                        flag;

  // DEVICES UNDER TEST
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
      .s_axil_bready_i     (bready),
      .s_axil_araddr_i     (araddr),
      .s_axil_arvalid_i    (arvalid),
      .s_axil_arready_o    (arready),
      .s_axil_rdata_o      (rdata),
      .s_axil_rresp_o      (rresp),
      .s_axil_rvalid_o     (rvalid),
      .s_axil_rready_i     (rready),
      .lane_enable_o       (lane_enable),
      .resync_o            (resync_cmd),
      .settings_active_o   (settings_active),
      .settings_shadow_o   (settings_shadow),
      .commit_pending_o    (commit_pending),
      .bank_o              (cal_bank),
      .commit_apply_i      (commit_apply),
      .copy_now_o          (copy_now),
      .copy_done_i         (copy_done),
      .tbl_wr_en_o         (tbl_wr_en),
      .tbl_wr_addr_o       (tbl_wr_addr),
      .tbl_wr_data_o       (tbl_wr_data),
      .tbl_wr_strb_o       (tbl_wr_strb),
      .tbl_rd_en_o         (tbl_rd_en),
      .tbl_rd_addr_o       (tbl_rd_addr),
      .tbl_rd_data_i       (tbl_rd_data),
      .locked_i            (locked),
      .ever_locked_i       (ever_locked),
      .resync_active_i     (resync_active),
      .phase_i             (phase),
      .lane_skew_i         (lane_skew),
      .lane_err_i          (lane_err),
      .frame_report_valid_i(frame_report_valid),
      .frame_report_i      (frame_report),
      .lane_data_i         ('0),
      .lane_valid_i        ('0),
      .lane_accept_i       ('0),
      .t0_i                (frame_report_valid),
      .t0_tag_i            ('0),
      .lane_fail_valid_i   (1'b0),
      .lane_fail_i         ('0),
      .out_tdata_i         ('0),
      .out_tvalid_i        (1'b0),
      .out_tready_i        (1'b0),
      .out_tlast_i         (1'b0),
      .spy_tdata_o         (spy_tdata),
      .spy_tvalid_o        (spy_tvalid),
      .spy_tready_i        (1'b1),
      .spy_tlast_o         (spy_tlast)
  );

  cct_calib #(
      .Cfg      (Cfg),
      .in_row_t (lane_row_t),
      .out_row_t(cal_row_t)
  ) u_calib (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (lane_row_valid),
      .in_row_i     (lane_row),
      .in_tag_i     (lane_row_tag),
      .out_valid_o  (cal_valid),
      .out_row_o    (cal_row),
      .out_tag_o    (cal_tag),
      .tbl_wr_en_i  (tbl_wr_en),
      .tbl_wr_addr_i(tbl_wr_addr),
      .tbl_wr_data_i(tbl_wr_data),
      .tbl_wr_strb_i(tbl_wr_strb),
      .tbl_rd_en_i  (tbl_rd_en),
      .tbl_rd_addr_i(tbl_rd_addr),
      .tbl_rd_data_o(tbl_rd_data),
      .copy_now_i   (copy_now),
      .copy_done_o  (copy_done)
  );

  cct_pileup #(
      .Cfg      (Cfg),
      .in_row_t (cal_row_t),
      .out_row_t(replay_row_t)
  ) u_pileup (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (cal_valid),
      .in_row_i         (cal_row),
      .in_tag_i         (cal_tag),
      .lane_fail_valid_i(lane_fail_valid),
      .lane_fail_i      (lane_fail),
      .out_valid_o      (replay_valid),
      .out_row_o        (replay_row),
      .out_tag_o        (replay_tag),
      .density_valid_o  (density_valid),
      .density_o        (density),
      .flag_valid_o     (flag_valid),
      .flag_o           (flag)
  );

  // CYCLES
  // Inputs driven while cyc is n are sampled at edge n, and checks at edge n see cycle n.
  int cyc = 0;

  // MODEL STATE
  logic [31:0] m_cal_shadow[NE][16];
  logic [31:0] m_cal_active[NE][16];
  logic [63:0] m_mask_shadow[NP];
  logic [63:0] m_mask_active[NP];
  logic [31:0] m_set_shadow[7];
  logic [31:0] m_set_active[7];
  logic [31:0] m_lane_enable;
  logic [31:0] m_spy_match;
  bit m_spy_armed;
  bit m_pending;  // STATUS.COMMIT_PENDING as the scenario knows it
  bit m_wait_t0;  // commit accepted after lock, not yet applied
  bit tb_bank;
  int tb_seq;

  // Counters are rebuilt from the log of reported increments
  typedef struct {
    int          cycle;
    logic [63:0] inc[NumCnt];
  } report_log_t;

  report_log_t report_log[$];
  logic [63:0] m_snap[NumCnt];
  logic [63:0] m_base[NumCnt];
  int m_log_from[NumCnt];

  typedef enum {
    KNone,
    KId,
    KBuild,
    KCtrl,
    KStatus,
    KLaneEnable,
    KSetting,
    KSkew,
    KCounter,
    KCal,
    KMask,
    KSpyCtrl,
    KSpyStatus,
    KSpyMatch,
    KSpyEvent
  } kind_e;

  typedef struct {
    kind_e kind;
    int    index;
    int    sub;
  } decoded_t;

  // BUS ENGINE STATE
  // The scenario queues accesses with plain function calls. The write and the read engine
  // present them, check acceptance in the first cycle and queue the expected responses.
  typedef struct {
    int          at;       // presentation cycle, -1 for the next free cycle
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          predict;  // response and read data from the model
    logic [1:0]  resp;
    bit          check;    // compare read data
    int          id;
  } bus_op_t;

  typedef struct {
    int          cycle;
    logic [15:0] addr;
    logic [1:0]  resp;
    logic [31:0] data;
    bit          check;
    int          id;
  } resp_exp_t;

  bus_op_t wr_ops[$];
  bus_op_t rd_ops[$];
  resp_exp_t exp_b[$];
  resp_exp_t exp_r[$];
  int accepted[int];
  logic [33:0] read_result[int];
  logic [1:0] write_result[int];
  int resync_seen[$];
  int next_id = 0;
  bit engines_hold = 0;  // hand-driven cases own the bus
  bit wr_engine_busy = 0;  // access taken from the queue, response not yet expected
  bit rd_engine_busy = 0;

  // Register outputs are compared after the edge has settled. The split-handshake cases update
  // the model late and turn the comparison off while they run.
  bit check_outputs = 1;

  // STREAM PREDICTIONS
  typedef struct {
    int       cycle;
    cal_row_t row;
    cct_tag_t tag;
  } cal_exp_t;

  typedef struct {
    int          t0;
    int          index;
    replay_row_t row;
    cct_tag_t    tag;
  } rep_exp_t;

  typedef struct {
    int                         t0;
    logic [NE-1:0][EtWidth-1:0] density;
    cct_flag_report_t           flag;
  } den_exp_t;

  cal_exp_t exp_cal[$];
  rep_exp_t exp_rep[$];
  den_exp_t exp_den[$];
  int replay_offset = -1;
  int density_offset = -1;
  int last_replay_cycle = 0;
  int rows_checked = 0;

  // INGEST MODEL
  // Each event is decided at its T0 (commit apply, bank, tag), predicted in full, and then
  // driven as 72 rows from T0+17 with the lane-failure mask at T0+fail_at.
  typedef struct {
    int            t0;
    logic [NL-1:0] lanes;    // failed lanes
    int            fail_at;  // mask cycle after T0
    int            kind;     // tower mix
  } event_req_t;

  event_req_t event_reqs[$];
  event_req_t drives[$];
  lane_row_t drive_rows[2][NP];
  cct_tag_t drive_tag[2];
  int check_at = -1;
  int events_started = 0;

  // Cases reached by the random events
  int seen_raw_sat = 0;
  int seen_clamp_high = 0;
  int seen_clamp_zero = 0;
  int seen_masked = 0;
  int seen_failed_rings = 0;
  int seen_empty_rings = 0;
  int seen_density = 0;
  int seen_commits = 0;

  // FRAME REPORT REQUESTS
  typedef struct {
    int cycle;
    bit valid;
    bit full;   // 127 clusters and every lane in error
  } report_req_t;

  report_req_t report_reqs[$];

  // SCENARIO RESULTS
  int reset_held_cycles = 0;
  int immediate_clear = -1;
  int applied_clear = -1;

  // White-box preload of live counters, forced for one edge. Nothing is reported in that cycle.
  bit preload_now = 0;
  int preload_cycle;

  // BENCH METHODS
  // Kept in a class so that the simulator compiles each once instead of at every call.
  class bench_t;

    // ADDRESSES
    function logic [15:0] reg_setting(int i);
      return 16'(32'h20 + 4 * i);
    endfunction

    function logic [15:0] reg_skew(int k);
      return 16'(32'h80 + 4 * k);
    endfunction

    function logic [15:0] reg_counter(int i, bit high);
      int base;
      base = i < NumFrameCnt ? 32'h100 + 8 * i : 32'h200 + 8 * (i - NumFrameCnt);
      return 16'(base + (high ? 4 : 0));
    endfunction

    function logic [15:0] reg_cal(int r, int s);
      return 16'(32'h1000 + 4 * (16 * r + s));
    endfunction

    function logic [15:0] reg_mask(int p, bit high);
      return 16'(32'h2000 + 8 * p + (high ? 4 : 0));
    endfunction

    // TIMING AND FAILURE
    function void fail(string msg);
      `UNIT_FAIL($sformatf("[%s] cycle %0d: %s", Name, cyc, msg));
    endfunction

    task at_cycle(int n);
      if (cyc > n) fail($sformatf("scenario late for cycle %0d", n));
      while (cyc < n) @(negedge clk);
    endtask

    task idle(int n);
      repeat (n) @(negedge clk);
    endtask

    // REGISTER MODEL
    function void model_reset();
      for (int r = 0; r < NE; r++) begin
        for (int s = 0; s < 16; s++) begin
          m_cal_shadow[r][s] = 32'h100;
          m_cal_active[r][s] = 32'h100;
        end
      end
      for (int p = 0; p < NP; p++) begin
        m_mask_shadow[p] = '0;
        m_mask_active[p] = '0;
      end
      for (int i = 0; i < 7; i++) begin
        m_set_shadow[i] = SetReset[i];
        m_set_active[i] = SetReset[i];
      end
      m_lane_enable = (32'd1 << NL) - 1;
      m_spy_match = '0;
      m_spy_armed = 0;
      m_pending = 0;
      m_wait_t0 = 0;
      tb_bank = 0;
      tb_seq = 0;
      for (int i = 0; i < NumCnt; i++) begin
        m_snap[i] = '0;
        m_base[i] = '0;
        m_log_from[i] = 0;
      end
      report_log.delete();
    endfunction

    function cct_settings_t settings_of(logic [31:0] values[7]);
      cct_settings_t s;
      s.seed_thr = values[0][12:0];
      s.nbr_thr = values[1][12:0];
      s.pu_cut = values[2][12:0];
      s.jet_thr = values[3][15:0];
      s.ht_thr = values[4][15:0];
      s.bcid_step = values[5][11:0];
      s.orbit_len = values[6][11:0];
      return s;
    endfunction

    function logic [63:0] live_before(int i, int c);
      logic [63:0] total;
      total = m_base[i];
      foreach (report_log[n]) begin
        if (report_log[n].cycle >= m_log_from[i] && report_log[n].cycle < c) begin
          total += report_log[n].inc[i];
        end
      end
      return total;
    endfunction

    function logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] merged;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
      return merged;
    endfunction

    // Map from the register table: index is the setting, lane, counter, ring or row, and sub is
    // the segment, the counter word or the mask word.
    function decoded_t model_decode(logic [15:0] addr);
      int a;
      decoded_t d;
      a = int'(addr);
      d = '{kind: KNone, index: 0, sub: 0};
      if (a % 4 != 0) return d;
      if (a == 0) d.kind = KId;
      else if (a == 4) d.kind = KBuild;
      else if (a == 8) d.kind = KCtrl;
      else if (a == 12) d.kind = KStatus;
      else if (a == 16) d.kind = KLaneEnable;
      else if (a >= 'h20 && a <= 'h38) d = '{kind: KSetting, index: (a - 'h20) / 4, sub: 0};
      else if (a >= 'h80 && a < 'h80 + 4 * NL) d = '{kind: KSkew, index: (a - 'h80) / 4, sub: 0};
      else if (a >= 'h100 && a < 'h100 + 8 * NumFrameCnt)
        d = '{kind: KCounter, index: (a - 'h100) / 8, sub: (a / 4) % 2};
      else if (a >= 'h200 && a < 'h200 + 8 * NL)
        d = '{kind: KCounter, index: NumFrameCnt + (a - 'h200) / 8, sub: (a / 4) % 2};
      else if (a == 'h300) d.kind = KSpyCtrl;
      else if (a == 'h304) d.kind = KSpyStatus;
      else if (a == 'h308) d.kind = KSpyMatch;
      else if (a == 'h30C) d.kind = KSpyEvent;
      else if (a >= 'h1000 && a < 'h1000 + 64 * NE)
        d = '{kind: KCal, index: (a - 'h1000) / 64, sub: ((a - 'h1000) / 4) % 16};
      else if (a >= 'h2000 && a < 'h2000 + 8 * NP)
        d = '{kind: KMask, index: (a - 'h2000) / 8, sub: (a / 4) % 2};
      return d;
    endfunction

    function logic [31:0] model_status();
      return {17'b0, phase, 4'b0, ever_locked, resync_active, m_pending, locked};
    endfunction

    function void model_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      decoded_t d;
      d = model_decode(addr);
      data = '0;
      resp = Okay;
      case (d.kind)
        KNone: resp = Slverr;
        KId: data = 32'h43435401;
        KBuild: data = 32'(NE) | (32'(NL) << 8) | (32'(Cfg.latency) << 16);
        KCtrl: data = '0;
        KStatus: data = model_status();
        KLaneEnable: data = m_lane_enable;
        KSetting: data = m_set_shadow[d.index];
        KSkew: data = 32'(lane_skew[d.index]);
        KCounter: data = d.sub == 1 ? m_snap[d.index][63:32] : m_snap[d.index][31:0];
        KCal: data = m_cal_shadow[d.index][d.sub];
        KMask: data = d.sub == 1 ? m_mask_shadow[d.index][63:32] : m_mask_shadow[d.index][31:0];
        KSpyMatch: data = m_spy_match;
        KSpyStatus: data = 32'(m_spy_armed);
        default: ;
      endcase
    endfunction

    function logic [1:0] model_resp(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      decoded_t d;
      d = model_decode(addr);
      if (d.kind == KNone) return Slverr;
      if (m_pending && d.kind inside {KSetting, KCal, KMask}) return Slverr;
      if (m_pending && d.kind == KCtrl && strb[0] && data[0]) return Slverr;
      // The spy sees no traffic here, so neither buffer is ever captured or read.
      if (d.kind == KSpyCtrl && strb[0] && (data[2] || data[3] || $countones(data[3:0]) > 1))
        return Slverr;
      return Okay;
    endfunction

    // Model side of a write that was answered OKAY, applied at the edge that accepted it.
    function void model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      decoded_t d;
      logic [63:0] word;
      d = model_decode(addr);
      case (d.kind)
        KLaneEnable: m_lane_enable = strobe_merge(m_lane_enable, data, strb) & ((32'd1 << NL) - 1);
        KSpyMatch: m_spy_match = strobe_merge(m_spy_match, data, strb) & 32'h0001_0FFF;
        KSpyCtrl: begin
          if (strb[0] && data[0]) m_spy_armed = 1;
          if (strb[0] && data[1]) m_spy_armed = 0;
        end
        KSetting: begin
          m_set_shadow[d.index] = strobe_merge(m_set_shadow[d.index], data, strb) &
              ((32'd1 << SetWidth[d.index]) - 1);
        end
        KCal: m_cal_shadow[d.index][d.sub] = strobe_merge(m_cal_shadow[d.index][d.sub], data, strb);
        KMask: begin
          word = m_mask_shadow[d.index];
          if (d.sub == 1) word[63:32] = strobe_merge(word[63:32], data, strb);
          else word[31:0] = strobe_merge(word[31:0], data, strb);
          m_mask_shadow[d.index] = word & ((64'd1 << NE) - 1);
        end
        KCtrl: begin
          if (strb[0] && data[2]) begin
            for (int i = 0; i < NumCnt; i++) m_snap[i] = live_before(i, cyc);
          end
          if (strb[0] && data[0]) begin
            m_pending = 1;
            if (!ever_locked) begin
              m_cal_active  = m_cal_shadow;
              m_mask_active = m_mask_shadow;
              m_set_active  = m_set_shadow;
            end else begin
              m_wait_t0 = 1;
            end
          end
        end
        default: ;
      endcase
    endfunction

    // BUS ACCESSES
    function int push_op(bit write, int at, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                         bit predict, logic [1:0] resp, bit check);
      bus_op_t op;
      op = '{
          at: at,
          addr: addr,
          data: data,
          strb: strb,
          predict: predict,
          resp: resp,
          check: check,
          id: next_id
      };
      if (write) wr_ops.push_back(op);
      else rd_ops.push_back(op);
      next_id++;
      return op.id;
    endfunction

    function void wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, int at = -1);
      void'(push_op(1, at, addr, data, strb, 1, Okay, 0));
    endfunction

    function void wr_resp(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, logic [1:0] resp,
                          int at = -1);
      void'(push_op(1, at, addr, data, strb, 0, resp, 0));
    endfunction

    function void rd(logic [15:0] addr, int at = -1);
      void'(push_op(0, at, addr, '0, '0, 1, Okay, 1));
    endfunction

    function void rd_exp(logic [15:0] addr, logic [31:0] data, logic [1:0] resp, int at = -1);
      void'(push_op(0, at, addr, data, '0, 0, resp, 1));
    endfunction

    function int rd_raw(logic [15:0] addr, int at = -1);
      return push_op(0, at, addr, '0, '0, 0, Okay, 0);
    endfunction

    task sync();
      while (wr_ops.size() != 0 || rd_ops.size() != 0 || exp_b.size() != 0 || exp_r.size() != 0 ||
             wr_engine_busy || rd_engine_busy || awvalid || wvalid || arvalid) begin
        @(negedge clk);
      end
    endtask

    // Hand-driven channels for the ordering and backpressure cases
    task aw_send(logic [15:0] addr, output int acc);
      awaddr  = addr;
      awvalid = 1'b1;
      do @(posedge clk); while (!awready);
      acc = cyc;
      @(negedge clk);
      awvalid = 1'b0;
      awaddr  = 16'($urandom);
    endtask

    task w_send(logic [31:0] data, logic [3:0] strb, output int acc);
      wdata  = data;
      wstrb  = strb;
      wvalid = 1'b1;
      do @(posedge clk); while (!wready);
      acc = cyc;
      @(negedge clk);
      wvalid = 1'b0;
      wdata  = $urandom;
    endtask

    task ar_send(logic [15:0] addr, output int acc);
      araddr  = addr;
      arvalid = 1'b1;
      do @(posedge clk); while (!arready);
      acc = cyc;
      @(negedge clk);
      arvalid = 1'b0;
      araddr  = 16'($urandom);
    endtask

    // EVENT MODEL
    function logic [13:0] model_cal(logic [15:0] word, logic [31:0] entry, bit masked);
      int x;
      int gain;
      int offset;
      int v;
      x = int'(word[12:0]);
      gain = int'(entry[15:0]);
      offset = int'($signed(entry[31:16]));
      if (masked) return '0;
      if (word[13]) return {1'b1, 13'd8191};
      v = ((x * gain) >> 8) + offset;
      if (v < 0) return '0;
      if (v > 8191) return {1'b1, 13'd8191};
      return {1'b0, 13'(v)};
    endfunction

    function logic [15:0] gen_tower(int kind, int e);
      int u;
      logic [12:0] et;
      logic sat;
      u   = $urandom_range(0, 99);
      sat = 1'b0;
      case (kind)
        0: begin
          if (u < 60) et = 13'($urandom_range(0, 40));
          else if (u < 85) et = 13'($urandom_range(0, 8191));
          else if (u < 97) et = 13'($urandom_range(7000, 8191));
          else begin
            et  = 13'($urandom_range(0, 8191));
            sat = 1'b1;
          end
        end
        1: begin
          et  = 13'($urandom_range(0, 30));
          sat = u == 0;
        end
        3: et = 13'($urandom_range(0, 100));
        default: begin
          et  = e < 4 ? 13'($urandom_range(4000, 8191)) : 13'($urandom_range(0, 60));
          sat = u < 2;
        end
      endcase
      return {2'($urandom), sat, et};
    endfunction

    function cct_tag_t junk_tag();
      logic [$bits(cct_tag_t)+31:0] bits;
      for (int i = 0; i < $bits(cct_tag_t); i += 32) bits[i+:32] = $urandom;
      return cct_tag_t'(bits[$bits(cct_tag_t)-1:0]);
    endfunction

    function void schedule_event(int t0, logic [NL-1:0] lanes, int fail_at, int kind);
      event_req_t ev;
      ev = '{t0: t0, lanes: lanes, fail_at: fail_at, kind: kind};
      event_reqs.push_back(ev);
    endfunction

    function bit start_event(event_req_t ev);
      logic        [15:0] raw     [NP] [NE];
      logic        [13:0] zeroed  [NP] [NE];
      logic        [13:0] t;
      cct_tag_t           tag;
      bit                 apply;
      cal_row_t           crow;
      replay_row_t        rrow;
      den_exp_t           dexp;
      int                 sum;
      int                 count;
      int                 rho     [NE];
      int                 phi;
      int                 slot;
      bit                 any_sat;

      apply = m_wait_t0;
      if (commit_pending !== apply) begin
        fail($sformatf("commit_pending %0b at T0, model expects %0b", commit_pending, apply));
      end
      if (apply) begin
        seen_commits++;
        tb_bank = !tb_bank;
        m_cal_active = m_cal_shadow;
        m_mask_active = m_mask_shadow;
        m_set_active = m_set_shadow;
        m_wait_t0 = 0;
      end
      tag.seq = 16'(tb_seq);
      tag.bcid = 12'($urandom);
      tag.resync = 1'b0;
      tag.bank = tb_bank;
      tag.settings = settings_of(m_set_active);
      tb_seq++;
      slot = events_started % 2;
      events_started++;

      for (int r = 0; r < NP; r++) begin
        for (int e = 0; e < NE; e++) raw[r][e] = gen_tower(ev.kind, e);
        drive_rows[slot][r].first = r == 0;
        drive_rows[slot][r].last  = r == NP - 1;
        drive_rows[slot][r].phi   = 7'(r);
        for (int e = 0; e < NE; e++) drive_rows[slot][r].tower[e] = raw[r][e];
      end
      drive_tag[slot] = tag;
      drives.push_back(ev);

      // calibrated rows
      for (int r = 0; r < NP; r++) begin
        crow.first = r == 0;
        crow.last  = r == NP - 1;
        crow.phi   = 7'(r);
        for (int e = 0; e < NE; e++) begin
          t = model_cal(raw[r][e], m_cal_active[e][raw[r][e][12:9]], m_mask_active[r][e]);
          if (m_mask_active[r][e]) seen_masked++;
          else if (raw[r][e][13]) seen_raw_sat++;
          else if (t[13]) seen_clamp_high++;
          else if (t == 0 && model_cal(
                  raw[r][e], m_cal_active[e][raw[r][e][12:9]] & 32'h0000_FFFF, 0
              ) != 0)
            seen_clamp_zero++;
          crow.tower[e] = t;
          zeroed[r][e]  = ev.lanes[e/4] ? 14'd0 : t;
        end
        exp_cal.push_back('{cycle: ev.t0 + 20 + r, row: crow, tag: tag});
      end

      // density per ring
      any_sat = 0;
      for (int e = 0; e < NE; e++) begin
        sum   = 0;
        count = 0;
        for (int r = 0; r < NP; r++) begin
          if (!zeroed[r][e][13] && int'(zeroed[r][e][12:0]) < int'(tag.settings.pu_cut)) begin
            sum += int'(zeroed[r][e][12:0]);
            count++;
          end
          if (zeroed[r][e][13]) any_sat = 1;
        end
        if (ev.lanes[e/4]) seen_failed_rings++;
        else if (count == 0) seen_empty_rings++;
        if (ev.lanes[e/4] || count == 0) rho[e] = 0;
        else rho[e] = int'((longint'(sum) * (longint'(65536) / longint'(count))) >>> 16);
        dexp.density[e] = 13'(rho[e]);
        if (rho[e] != 0) seen_density++;
      end
      dexp.t0 = ev.t0;
      dexp.flag = '0;
      dexp.flag.slot = tag.seq[2:0];
      dexp.flag.flags.sat = any_sat;
      exp_den.push_back(dexp);

      // replay rows 64 to 71, 0 to 71, 0 to 7
      for (int i = 0; i < 88; i++) begin
        phi = i < 8 ? 64 + i : (i < 80 ? i - 8 : i - 80);
        rrow.first = i == 0;
        rrow.last = i == 87;
        rrow.phi = 7'(phi);
        rrow.index = 7'(i);
        for (int e = 0; e < NE; e++) begin
          rrow.raw[e] = zeroed[phi][e];
          if (zeroed[phi][e][13]) rrow.tower[e] = {1'b1, 13'd8191};
          else if (int'(zeroed[phi][e][12:0]) > rho[e])
            rrow.tower[e] = {1'b0, 13'(int'(zeroed[phi][e][12:0]) - rho[e])};
          else rrow.tower[e] = '0;
        end
        exp_rep.push_back('{t0: ev.t0, index: i, row: rrow, tag: tag});
      end
      return apply;
    endfunction

    function void schedule_report(int cycle, bit valid, bit full = 0);
      report_req_t req;
      req = '{cycle: cycle, valid: valid, full: full};
      report_reqs.push_back(req);
    endfunction

    // SCENARIO HELPERS
    function logic [31:0] random_cal_word();
      int u;
      logic [15:0] gain;
      logic [15:0] offset;
      u = $urandom_range(0, 99);
      if (u < 75) gain = 16'($urandom_range('h0c0, 'h140));
      else if (u < 90) gain = 16'($urandom_range('h1000, 'hffff));
      else gain = 16'($urandom_range(0, 4));
      u = $urandom_range(0, 99);
      if (u < 70) offset = 16'($urandom_range(0, 40) - 20);
      else if (u < 85) offset = 16'(-$urandom_range(5000, 9000));
      else offset = 16'($urandom_range(5000, 9000));
      return {offset, gain};
    endfunction

    function void update_rings(int first_ring, int rings, int first_row, int rows);
      for (int r = first_ring; r < first_ring + rings; r++) begin
        for (int s = 0; s < 16; s++) wr(reg_cal(r % NE, s), random_cal_word(), 4'hF);
      end
      for (int p = first_row; p < first_row + rows; p++) begin
        wr(reg_mask(p, 0), $urandom & $urandom & $urandom, 4'hF);
        wr(reg_mask(p, 1), $urandom & $urandom, 4'hF);
      end
    endfunction

    function void read_counters();
      for (int i = 0; i < NumCnt; i++) begin
        rd(reg_counter(i, 0));
        rd(reg_counter(i, 1));
      end
    endfunction

    // STATUS read in every third cycle from first to last, as fast as the read side takes them.
    // Returns the acceptance cycle of the first read with the pending bit clear, after checking
    // that it stays clear.
    task poll_pending(int first, int last, output int cleared);
      int ids[$];
      logic [33:0] v;
      bit seen_clear;
      while (rd_ops.size() != 0 || exp_r.size() != 0 || rd_engine_busy || arvalid) @(negedge clk);
      if (first <= cyc) fail($sformatf("STATUS poll from %0d scheduled late", first));
      for (int c = first; c <= last; c += 3) ids.push_back(rd_raw(RegStatus, c));
      sync();
      cleared = -1;
      seen_clear = 0;
      foreach (ids[i]) begin
        v = read_result[ids[i]];
        if (v[1] === 1'b0 && !seen_clear) begin
          seen_clear = 1;
          cleared = accepted[ids[i]];
        end else if (v[1] === 1'b1 && seen_clear) begin
          fail("COMMIT_PENDING set again without a commit");
        end
      end
      if (!seen_clear) fail($sformatf("COMMIT_PENDING still set at cycle %0d", last));
      if (cleared == first) fail($sformatf("COMMIT_PENDING already clear at cycle %0d", first));
    endtask

    // A SEED_THR write beside a STATUS read in every third cycle from first to last. Each write
    // must be refused exactly when its read returns COMMIT_PENDING set. Returns the acceptance
    // cycle of the first pair with the bit clear and leaves the model with the last value written.
    task poll_pending_writes(int first, int last, output int cleared);
      int          write_ids [$];
      int          read_ids  [$];
      logic [12:0] values    [$];
      logic [12:0] value;
      logic [33:0] status;
      logic [ 1:0] resp;
      int          last_okay;
      sync();
      if (first <= cyc) fail($sformatf("STATUS and write poll from %0d scheduled late", first));
      engines_hold  = 1;
      check_outputs = 0;
      at_cycle(first);
      for (int c = first; c <= last; c += 3) begin
        value   = 13'($urandom);
        awaddr  = RegSeedThr;
        wdata   = 32'(value);
        wstrb   = 4'hF;
        awvalid = 1'b1;
        wvalid  = 1'b1;
        araddr  = RegStatus;
        arvalid = 1'b1;
        exp_b.push_back('{cycle: c + 2, addr: RegSeedThr, resp: AnyResp, data: '0, check: 0,
                        id: next_id});
        write_ids.push_back(next_id++);
        exp_r.push_back('{cycle: c + 2, addr: RegStatus, resp: Okay, data: '0, check: 0,
                        id: next_id});
        read_ids.push_back(next_id++);
        values.push_back(value);
        @(posedge clk);
        if (!(awready && wready && arready))
          fail($sformatf("write and STATUS read not accepted together at cycle %0d", c));
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
        idle(2);
      end
      awaddr = 16'($urandom);
      araddr = 16'($urandom);
      wdata  = $urandom;
      sync();

      cleared   = -1;
      last_okay = -1;
      foreach (read_ids[i]) begin
        status = read_result[read_ids[i]];
        resp   = write_result[write_ids[i]];
        if (resp !== (status[1] ? Slverr : Okay)) begin
          fail($sformatf(
               "write at cycle %0d answered %0d beside COMMIT_PENDING %b",
               first + 3 * i,
               resp,
               status[1]
               ));
        end
        if (status[1] === 1'b0 && cleared < 0) cleared = first + 3 * i;
        if (status[1] === 1'b1 && cleared >= 0) fail("COMMIT_PENDING set again without a commit");
        if (resp === Okay) last_okay = i;
      end
      if (cleared < 0) fail($sformatf("COMMIT_PENDING still set at cycle %0d", last));
      if (cleared == first) fail($sformatf("COMMIT_PENDING already clear at cycle %0d", first));
      model_write(RegSeedThr, 32'(values[last_okay]), 4'hF);
      engines_hold  = 0;
      check_outputs = 1;
    endtask

    // SCENARIO PHASES
    task phase_reset_and_map();
      logic [15:0] unmapped[$];
      int at;
      model_reset();

      // reset falls before the first clock edge
      #1 rst_n = 1'b0;
      idle(4);

      // second cycle after reset, the first with the readies high
      idle(1);
      rst_n   = 1'b1;
      wr_free = cyc + 1;
      rd_free = cyc + 1;
      rd(RegId, cyc + 1);
      rd(RegBuild);
      rd(RegCtrl);
      rd(RegStatus);
      rd(RegLaneEnable);
      for (int i = 0; i < 7; i++) rd(reg_setting(i));
      for (int k = 0; k < NL; k++) lane_skew[k] = 5'($urandom);
      for (int k = 0; k < NL; k++) rd(reg_skew(k));
      read_counters();
      for (int r = 0; r < NE; r++) rd(reg_cal(r, r % 16));
      for (int p = 0; p < NP; p += 7) begin
        rd(reg_mask(p, 0));
        rd(reg_mask(p, 1));
      end
      sync();

      // status inputs
      locked = 1'b1;
      resync_active = 1'b1;
      phase = 7'h5A;
      rd(RegStatus);
      sync();
      ever_locked = 1'b1;
      phase = 7'h7F;
      rd(RegStatus);
      sync();
      locked = 1'b0;
      resync_active = 1'b0;
      ever_locked = 1'b0;
      phase = 7'd3;
      rd(RegStatus);

      // unmapped addresses
      unmapped = '{
          16'h0002,
          16'h0014,
          16'h0018,
          16'h001C,
          16'h003C,
          16'h0040,
          16'h007C,
          reg_skew(NL),
          16'h00FC,
          16'h0140,
          16'h01FC,
          reg_counter(NumFrameCnt + NL, 0),
          reg_counter(NumFrameCnt + NL, 1),
          16'h02FC,
          16'h0310,
          16'h0302,
          16'h0FFC,
          reg_cal(NE, 0),
          16'h1FFC,
          reg_mask(NP, 0),
          reg_mask(NP, 1),
          16'h3000,
          16'h4000,
          16'h8020,
          16'hFFFC,
          16'h1001,
          16'h2003
      };
      foreach (unmapped[i]) rd_exp(unmapped[i], 32'h0, Slverr);
      foreach (unmapped[i]) wr_resp(unmapped[i], 32'h00FF_FFFF, 4'hF, Slverr);

      // spy registers with nothing captured
      rd(16'h0300);
      rd(16'h0304);
      rd(16'h0308);
      rd(16'h030C);
      wr(16'h0308, 32'hFFFF_FFFF, 4'hF);
      rd(16'h0308);
      wr(16'h0308, 32'h0000_0ABC, 4'h1);
      rd(16'h0308);
      wr(16'h0308, 32'h0000_0000, 4'h4);
      rd(16'h0308);
      wr(16'h0300, 32'h4, 4'hF);
      wr(16'h0300, 32'h8, 4'h1);
      wr(16'h0300, 32'h3, 4'h1);
      wr(16'h0300, 32'h1, 4'h2);
      rd(16'h0304);
      wr(16'h0300, 32'h1, 4'h1);
      rd(16'h0304);
      wr(16'h0300, 32'h4, 4'h1);
      wr(16'h0300, 32'h1, 4'h1);
      rd(16'h0304);
      wr(16'h0300, 32'h2, 4'h1);
      rd(16'h0304);
      rd(16'h0300);
      rd(16'h030C);
      wr(16'h0304, 32'hFFFF_FFFF, 4'hF);
      wr(16'h030C, 32'hFFFF_FFFF, 4'hF);
      rd(16'h0304);
      rd(reg_cal(0, 0));
      rd(reg_cal(NE - 1, 15));
      rd(reg_mask(NP - 1, 1));
      rd(RegSeedThr);

      // read-only and command registers
      wr(RegId, 32'h1234_5678, 4'hF);
      wr(RegStatus, 32'hFFFF_FFFF, 4'hF);
      wr(reg_skew(0), 32'hFFFF_FFFF, 4'hF);
      wr(reg_counter(0, 0), 32'hFFFF_FFFF, 4'hF);
      wr(RegCtrl, 32'h0000_0007, 4'h0);
      wr(RegCtrl, 32'h0000_0700, 4'hE);
      sync();
      rd(RegId);
      rd(RegStatus);
      rd(reg_skew(0));
      rd(reg_counter(0, 0));
      rd(RegCtrl);
      sync();
      if (resync_seen.size() != 0) fail("resync pulse without a strobed command bit");
      if (m_pending) fail("commit without a strobed command bit");

      // resync pulse in the cycle after the write acts
      at = cyc + 1;
      wr(RegCtrl, 32'h2, 4'h1, at);
      sync();
      idle(2);
      if (resync_seen.size() != 1 || resync_seen[0] != at + 2)
        fail("resync pulse not in the cycle after the write's act cycle");
      resync_seen.delete();
    endtask

    task phase_strobes();
      for (int n = 0; n < 4 * NE; n++) begin
        wr(reg_cal($urandom_range(0, NE - 1), $urandom_range(0, 15)), $urandom, 4'($urandom));
      end
      for (int n = 0; n < 80; n++)
        wr(reg_mask($urandom_range(0, NP - 1), 1'($urandom)), $urandom, 4'($urandom));
      for (int i = 0; i < 7; i++) begin
        wr(reg_setting(i), $urandom, 4'($urandom));
        wr(reg_setting(i), $urandom, 4'($urandom));
      end
      wr(RegLaneEnable, $urandom, 4'h1);
      wr(RegLaneEnable, $urandom, 4'h2);
      sync();
      for (int r = 0; r < NE; r++) begin
        for (int s = 0; s < 16; s++) rd(reg_cal(r, s));
      end
      for (int p = 0; p < NP; p++) begin
        rd(reg_mask(p, 0));
        rd(reg_mask(p, 1));
      end
      for (int i = 0; i < 7; i++) rd(reg_setting(i));
      rd(RegLaneEnable);
      sync();
    endtask

    task phase_bus_order();
      logic [31:0] old_word;
      logic [31:0] new_word;
      logic [1:0] resp;
      logic [15:0] addr;
      int at;
      int acc_aw;
      int acc_w;
      int acc2_aw;
      int acc2_w;
      int acc_r;
      int acc2_r;

      // back-to-back writes beside back-to-back reads
      at = cyc + 2;
      wr(RegNbrThr, $urandom, 4'hF, at);
      wr(reg_cal(NE - 1, 15), $urandom, 4'hF);
      wr(reg_mask(5, 0), $urandom, 4'hF);
      wr(RegLaneEnable, $urandom, 4'hF);
      wr(16'h0014, $urandom, 4'hF);
      wr(RegPuCut, $urandom, 4'h3);
      rd(RegId, at);
      rd(reg_cal(0, 1));
      rd(reg_mask(9, 1));
      rd(16'h0044);
      rd(RegBuild);
      rd(reg_counter(2, 1));
      sync();
      for (int n = 0; n < 7; n++) rd(reg_setting(n));
      rd(reg_cal(NE - 1, 15));
      rd(reg_mask(5, 0));
      rd(RegLaneEnable);

      // read and write of one address in the same cycle: the read returns the old value
      for (int n = 0; n < 4; n++) begin
        case (n)
          0: addr = RegNbrThr;
          1: addr = reg_cal(0, 5);
          2: addr = reg_mask(3, 0);
          default: addr = reg_mask(NP - 1, 1);
        endcase
        sync();
        model_read(addr, old_word, resp);
        at = cyc + 1;
        wr(addr, $urandom, 4'hF, at);
        rd_exp(addr, old_word, Okay, at);
        rd(addr);
      end
      sync();

      // the hand-driven cases below update the model after the handshake
      engines_hold  = 1;
      check_outputs = 0;

      // AW two cycles before W, with reads of the same setting beside the write and after it
      model_read(RegSeedThr, old_word, resp);
      new_word = 32'($urandom_range(0, 8191));
      at = cyc;
      exp_b.push_back('{cycle: at + 4, addr: RegSeedThr, resp: Okay, data: '0, check: 0,
                      id: -1});
      fork
        aw_send(RegSeedThr, acc_aw);
        begin
          idle(2);
          w_send(new_word, 4'hF, acc_w);
        end
        begin
          @(posedge clk);
          @(posedge clk);
          if (awready || !wready) fail("address accepted alone, but awready high or wready low");
          @(negedge clk);
          ar_send(RegSeedThr, acc_r);
          exp_r.push_back('{cycle: acc_r + 2, addr: RegSeedThr, resp: Okay, data: old_word,
                          check: 1, id: -1});
          ar_send(RegSeedThr, acc2_r);
          exp_r.push_back('{cycle: acc2_r + 2, addr: RegSeedThr, resp: Okay, data: new_word,
                          check: 1, id: -1});
        end
      join
      if (acc_aw != at || acc_w != at + 2) fail("split write not accepted as presented");
      if (acc_r != at + 2 || acc2_r != at + 5) fail("reads beside a split write not accepted");
      model_write(RegSeedThr, new_word, 4'hF);
      sync();

      // W three cycles before AW, on a table word
      model_read(reg_cal(1, 2), old_word, resp);
      new_word = $urandom;
      at = cyc;
      exp_b.push_back('{cycle: at + 5, addr: reg_cal(1, 2), resp: Okay, data: '0, check: 0,
                      id: -1});
      fork
        w_send(new_word, 4'b1010, acc_w);
        begin
          idle(3);
          aw_send(reg_cal(1, 2), acc_aw);
        end
        begin
          @(posedge clk);
          @(posedge clk);
          if (!awready || wready) fail("data accepted alone, but wready high or awready low");
          @(negedge clk);
          idle(1);
          ar_send(reg_cal(1, 2), acc_r);
          exp_r.push_back('{cycle: acc_r + 2, addr: reg_cal(1, 2), resp: Okay, data: old_word,
                          check: 1, id: -1});
          ar_send(reg_cal(1, 2), acc2_r);
          exp_r.push_back('{cycle: acc2_r + 2, addr: reg_cal(1, 2), resp: Okay,
                          data: strobe_merge(old_word, new_word, 4'b1010), check: 1, id: -1});
        end
      join
      if (acc_w != at || acc_aw != at + 3) fail("split write not accepted as presented");
      if (acc_r != at + 3 || acc2_r != at + 6) fail("reads beside a split write not accepted");
      model_write(reg_cal(1, 2), new_word, 4'b1010);
      sync();

      // Write response held by bready, with the next write presented. Raising bready alone must
      // leave the readies low in that cycle, and the next write is accepted in the cycle after.
      bready = 1'b0;
      at = cyc;
      fork
        aw_send(RegJetThr, acc_aw);
        w_send(32'h0000_1234, 4'hF, acc_w);
      join
      if (acc_aw != at || acc_w != at) fail("write not accepted");
      model_write(RegJetThr, 32'h0000_1234, 4'hF);
      exp_b.push_back('{cycle: at + 5, addr: RegJetThr, resp: Okay, data: '0, check: 0, id: -1
                      });
      exp_b.push_back('{cycle: at + 8, addr: RegHtThr, resp: Okay, data: '0, check: 0, id: -1
                      });
      fork
        aw_send(RegHtThr, acc2_aw);
        w_send(32'h0000_0777, 4'h3, acc2_w);
        begin
          for (int c = at + 1; c <= at + 4; c++) begin
            @(posedge clk);
            if (bvalid !== (c > at + 1) || (bvalid && bresp !== Okay))
              fail("write response not valid from two cycles after acceptance, or not held");
            if (awready || wready) fail("second write accepted while the response is held");
          end
          @(negedge clk);
          bready = 1'b1;
          @(posedge clk);
          if (awready || wready) fail("awready or wready rose in the cycle in which bready rose");
        end
      join
      if (acc2_aw != at + 6 || acc2_w != at + 6)
        fail("held write not accepted in the cycle after the response was taken");
      model_write(RegHtThr, 32'h0000_0777, 4'h3);
      sync();

      // Read response held by rready across a write of the same table word, with the next read
      // presented. Raising rready alone must leave arready low in that cycle.
      model_read(reg_cal(2, 7), old_word, resp);
      rready = 1'b0;
      at = cyc;
      exp_b.push_back('{cycle: at + 3, addr: reg_cal(2, 7), resp: Okay, data: '0, check: 0,
                      id: -1});
      exp_r.push_back('{cycle: at + 5, addr: reg_cal(2, 7), resp: Okay, data: old_word,
                      check: 1, id: -1});
      exp_r.push_back('{cycle: at + 8, addr: RegId, resp: Okay, data: 32'h4343_5401, check: 1,
                      id: -1});
      ar_send(reg_cal(2, 7), acc_r);
      if (acc_r != at) fail("read not accepted");
      fork
        aw_send(reg_cal(2, 7), acc_aw);
        w_send(~old_word, 4'hF, acc_w);
        ar_send(RegId, acc2_r);
        begin
          for (int c = at + 1; c <= at + 4; c++) begin
            @(posedge clk);
            if (rvalid !== (c > at + 1) || (rvalid && (rdata !== old_word || rresp !== Okay)))
              fail("read response not valid from two cycles after acceptance, or not held");
            if (arready) fail("second read accepted while the response is held");
          end
          @(negedge clk);
          rready = 1'b1;
          @(posedge clk);
          if (arready) fail("arready rose in the cycle in which rready rose");
        end
      join
      if (acc_aw != at + 1 || acc_w != at + 1) fail("write beside a held read not accepted");
      if (acc2_r != at + 6)
        fail("held read not accepted in the cycle after the response was taken");
      model_write(reg_cal(2, 7), ~old_word, 4'hF);
      sync();

      engines_hold  = 0;
      check_outputs = 1;
      rd(RegSeedThr);
      rd(RegJetThr);
      rd(RegHtThr);
      rd(reg_cal(1, 2));
      rd(reg_cal(2, 7));
      sync();
    endtask

    task phase_counters();
      int c0;
      int at;
      logic [63:0] snap_before;
      c0 = cyc + 4;
      for (int n = 0; n < 30; n++) schedule_report(c0 + 3 * n, n % 5 != 4);

      // snapshot acting in the cycle of report 10, then again during the reads
      wr(RegCtrl, 32'h4, 4'h1, c0 + 29);
      read_counters();
      wr(RegCtrl, 32'h4, 4'h1, c0 + 32 + 3 * NumCnt);
      read_counters();
      sync();
      if (cyc < c0 + 90) at_cycle(c0 + 90);
      wr(RegCtrl, 32'h4, 4'h1);
      read_counters();
      sync();

      // White-box: preload two live counters near the 32-bit boundary to check the carry.
      preload_now = 1;
      while (preload_now) @(negedge clk);
      m_base[CntClusters] = 64'h0000_0000_FFFF_FF80;
      m_base[CntLane0] = 64'h0000_0001_FFFF_FFFF;
      m_log_from[CntClusters] = preload_cycle + 1;
      m_log_from[CntLane0] = preload_cycle + 1;
      schedule_report(cyc + 1, 1, 1);
      for (int n = 2; n < 6; n++) schedule_report(cyc + n, 1);
      wr(RegCtrl, 32'h4, 4'h1, cyc + 6);
      read_counters();
      sync();
      if (m_snap[CntClusters][63:32] != 1 || m_snap[CntLane0][63:32] != 2) begin
        fail("scenario error, counters did not cross 32 bits");
      end

      // leave the live counters ahead of the snapshot
      schedule_report(cyc + 1, 1);
      schedule_report(cyc + 2, 1);
      idle(4);

      // a counter read in the cycle of a snapshot returns the snapshot before it
      snap_before = m_snap[0];
      at = cyc + 2;
      wr(RegCtrl, 32'h4, 4'h1, at);
      rd(reg_counter(0, 0), at);
      rd(reg_counter(0, 0));
      sync();
      if (m_snap[0] == snap_before) fail("scenario error, the snapshot did not change");
    endtask

    task phase_immediate_commit();
      int at;
      int cleared;
      update_rings(0, NE, 0, NP);
      for (int i = 0; i < 7; i++) wr(reg_setting(i), $urandom, 4'hF);
      wr(RegPuCut, 32'd60, 4'hF);
      sync();
      at = cyc + 1;
      wr(RegCtrl, 32'h1, 4'h1, at);
      wr(RegLaneEnable, $urandom, 4'hF, at + 3);
      poll_pending(at + 1, at + 7, cleared);
      if (cleared > at + 4)
        fail($sformatf("immediate commit pending for %0d cycles", cleared - at));
      if (cleared <= at + 1) fail("COMMIT_PENDING not visible after a commit acted");
      immediate_clear = cleared - at;
      m_pending = 0;
      if (settings_active !== settings_of(m_set_shadow))
        fail("immediate commit left the active settings");

      // one event before lock, on the tables copied by copy_now
      at = cyc + 5;
      schedule_event(at, '0, 85, 0);
      at_cycle(at + 200);
    endtask

    task phase_locked_events();
      int            t0      [12];
      logic [NL-1:0] fails   [12];
      int            fail_at [12];
      int            cleared;
      ever_locked = 1'b1;
      locked = 1'b1;
      for (int k = 0; k < 12; k++) begin
        t0[k] = cyc + 200 + 90 * k;
        fail_at[k] = $urandom_range(20, 90);
        fails[k] = NL'($urandom) & NL'($urandom);
      end
      fails[0]   = '0;
      fails[2]   = '1;
      fails[3]   = NL'(1);
      fails[5]   = '0;
      fails[7]   = NL'(1) << (NL - 1);
      fail_at[1] = 90;
      fail_at[2] = 20;
      fail_at[4] = 89;
      fail_at[7] = 90;
      for (int k = 0; k < 12; k++) schedule_event(t0[k], fails[k], fail_at[k], k % 3);

      // commit A acting at T0(1) - 1, with the largest cut
      update_rings(0, 3, 0, 4);
      wr(RegPuCut, 32'd8191, 4'hF);
      sync();
      wr(RegCtrl, 32'h1, 4'h1, t0[1] - 2);
      wr(RegCtrl, 32'h5, 4'h1);  // the snapshot is refused along with the commit
      wr(RegSeedThr, 32'd99, 4'hF);
      wr(RegCtrl, 32'h1, 4'h1);
      wr(reg_cal(0, 0), 32'h0, 4'hF);
      wr(reg_mask(0, 0), 32'hFFFF_FFFF, 4'hF);
      wr(RegLaneEnable, $urandom, 4'hF);
      rd(reg_counter(0, 0), t0[1] + 3);
      rd(RegStatus);
      rd(reg_cal(1, 1));
      at_cycle(t0[1]);
      if (!m_pending) fail("scenario error, commit A refused");
      poll_pending(t0[1] + 15, t0[1] + 33, cleared);
      applied_clear = cleared - t0[1];
      m_pending = 0;
      rd(RegStatus);
      rd(reg_cal(0, 0));

      // commit B acting in the cycle of T0(3), so it applies at T0(4), with no cut
      update_rings(3, 2, 10, 3);
      wr(RegPuCut, 32'd0, 4'hF);
      sync();
      wr(RegCtrl, 32'h1, 4'h1, t0[3] - 1);
      wr(reg_cal(4, 4), 32'h0, 4'hF);
      rd(RegStatus, t0[3] - 1);
      rd(RegStatus, t0[3] + 2);
      poll_pending(t0[4] + 15, t0[4] + 33, cleared);
      if (cleared - t0[4] != applied_clear) fail("commit pending time changed");
      m_pending = 0;

      // commit C, a partial update in the middle of a slot
      wr(reg_cal(0, 0), random_cal_word(), 4'hF);
      wr(reg_mask(0, 0), 32'h0000_0001, 4'h1);
      wr(RegPuCut, 32'd100, 4'hF);
      wr(RegCtrl, 32'h1, 4'h1, t0[5] + 45);
      poll_pending_writes(t0[6] + 15, t0[6] + 33, cleared);
      if (cleared - t0[6] != applied_clear) fail("commit pending time changed");
      m_pending = 0;

      // shadow changes that stay in the shadow for two events, then commit D
      update_rings(NE - 3, 3, 60, 8);
      wr(RegPuCut, 32'd40, 4'hF);
      wr(RegCtrl, 32'h1, 4'h1, t0[9] - 2);
      poll_pending(t0[9] + 15, t0[9] + 33, cleared);
      m_pending = 0;

      at_cycle(t0[11] + 200);
      sync();
    endtask

    task phase_second_reset();
      int at;
      rst_n = 1'b0;
      ever_locked = 1'b0;
      locked = 1'b0;
      idle(3);
      model_reset();
      idle(1);
      rst_n   = 1'b1;
      wr_free = cyc + 1;
      rd_free = cyc + 1;
      rd(RegStatus, cyc + 1);
      rd(RegLaneEnable);
      for (int i = 0; i < 7; i++) rd(reg_setting(i));
      read_counters();
      for (int r = 0; r < NE; r++) begin
        for (int s = 0; s < 16; s++) rd(reg_cal(r, s));
      end
      for (int p = 0; p < NP; p++) begin
        rd(reg_mask(p, 0));
        rd(reg_mask(p, 1));
      end
      sync();

      // identity tables, then an event without any saturated tower
      at = cyc + 5;
      schedule_event(at, NL'(2), 60, 0);
      schedule_event(at + 90, '0, 80, 3);
      at_cycle(at + 290);
    endtask

    // Reset with AWVALID, WVALID and ARVALID held, on a table word, CTRL with every command,
    // SPY_CTRL with ARM, a mask word and a setting in turn. The table write and read still
    // presented at the release must be accepted in the second cycle after reset and act in the
    // third.
    task phase_reset_held_bus();
      logic [15:0] cal_addr;
      logic [31:0] cal_word;
      int resyncs;
      sync();
      engines_hold = 1;
      check_outputs = 0;
      resyncs = resync_seen.size();
      cal_addr = reg_cal(NE - 2, 9);
      cal_word = 32'hFE01_0203;

      rst_n = 1'b0;
      ever_locked = 1'b0;
      locked = 1'b0;
      model_reset();
      awvalid = 1'b1;
      wvalid  = 1'b1;
      arvalid = 1'b1;
      wstrb   = 4'hF;
      for (int n = 0; n < 6; n++) begin
        case (n)
          0: {awaddr, wdata, araddr} = {reg_cal(1, 3), 32'h0002_0345, reg_cal(1, 3)};
          1: {awaddr, wdata, araddr} = {RegCtrl, 32'h0000_0007, reg_mask(6, 0)};
          2: {awaddr, wdata, araddr} = {16'h0300, 32'h0000_0001, 16'h0304};
          3: {awaddr, wdata, araddr} = {reg_mask(6, 0), 32'hFFFF_FFFF, reg_counter(0, 0)};
          4: {awaddr, wdata, araddr} = {RegSeedThr, 32'h0000_1FFF, RegSeedThr};
          default: {awaddr, wdata, araddr} = {cal_addr, cal_word, cal_addr};
        endcase
        @(negedge clk);
        reset_held_cycles++;
      end

      // first cycle after reset, with the readies still low
      rst_n = 1'b1;
      exp_b.push_back('{cycle: cyc + 3, addr: cal_addr, resp: Okay, data: '0, check: 0, id: -1
                      });
      exp_r.push_back('{cycle: cyc + 3, addr: cal_addr, resp: Okay, data: 32'h100, check: 1,
                      id: -1});
      @(posedge clk);
      if (awready || wready || arready) fail("access accepted in the first cycle after reset");
      if (tbl_wr_en || tbl_rd_en) fail("table write or read passed on in the first cycle");
      @(negedge clk);
      @(posedge clk);
      if (!(awready && wready && arready))
        fail("access after reset not accepted in the second cycle");
      if (tbl_wr_en || tbl_rd_en) fail("table write or read passed on in its acceptance cycle");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      @(posedge clk);
      if (!(tbl_wr_en && tbl_rd_en)) fail("table write and read after reset not passed on");
      @(negedge clk);
      model_write(cal_addr, cal_word, 4'hF);
      sync();

      engines_hold  = 0;
      check_outputs = 1;
      rd(cal_addr);
      rd(reg_cal(1, 3));
      rd(reg_mask(6, 0));
      rd(RegSeedThr);
      rd(RegStatus);
      rd(16'h0304);
      read_counters();
      idle(8);
      sync();
      if (resync_seen.size() != resyncs) fail("resync command from a write held through reset");
    endtask

  endclass

  bench_t bench = new;

  // COUNTER PRELOAD
  initial begin
    forever begin
      @(negedge clk);
      if (preload_now) begin
        preload_cycle = cyc;
        force u_csr_spy.u_regs.count_q[CntClusters] = 64'h0000_0000_FFFF_FF80;
        force u_csr_spy.u_regs.count_q[CntLane0] = 64'h0000_0001_FFFF_FFFF;
        @(negedge clk);
        release u_csr_spy.u_regs.count_q[CntClusters];
        release u_csr_spy.u_regs.count_q[CntLane0];
        preload_now = 0;
      end
    end
  end

  // CYCLE COUNT
  always @(posedge clk) cyc <= cyc + 1;

  // SPY PORT
  // Nothing reaches the spy here, so its port stays idle. Its T0 input pulses with every frame
  // report, so no report comes without a T0 in flight.
  always @(negedge clk) begin
    if (spy_tvalid !== 1'b0 || spy_tlast !== 1'b0) bench.fail("spy port active without a capture");
  end

  // BUS ENGINES
  // An access acts in the cycle after its acceptance and answers in the cycle after that. The
  // model takes a write at the edge that ends its act cycle and a read in the middle of its act
  // cycle, so a read sees every write that acted before it and none that acts with it.
  int wr_free = 0;  // first cycle in which the write side takes an access again
  int rd_free = 0;

  initial begin : write_engine
    bus_op_t op;
    logic [1:0] resp;
    int acc;
    forever begin
      @(negedge clk);
      while (!engines_hold && wr_ops.size() != 0 && wr_ops[0].at <= cyc && cyc >= wr_free) begin
        op = wr_ops.pop_front();
        wr_engine_busy = 1;
        if (op.at >= 0 && op.at != cyc)
          bench.fail($sformatf("write %h due at %0d presented late", op.addr, op.at));
        awaddr  = op.addr;
        awvalid = 1'b1;
        wdata   = op.data;
        wstrb   = op.strb;
        wvalid  = 1'b1;
        @(posedge clk);
        if (!(awready && wready))
          bench.fail($sformatf("write %h not accepted in its first cycle", op.addr));
        acc = cyc;
        accepted[op.id] = acc;
        @(negedge clk);
        awvalid = 1'b0;
        wvalid  = 1'b0;
        awaddr  = 16'($urandom);
        wdata   = $urandom;
        wstrb   = 4'($urandom);
        @(posedge clk);
        resp = op.predict ? bench.model_resp(op.addr, op.data, op.strb) : op.resp;
        if (resp == Okay) bench.model_write(op.addr, op.data, op.strb);
        exp_b.push_back('{cycle: acc + 2, addr: op.addr, resp: resp, data: '0, check: 0,
                        id: op.id});
        wr_free = acc + 3;
        wr_engine_busy = 0;
      end
    end
  end

  initial begin : read_engine
    bus_op_t op;
    int acc;
    forever begin
      @(negedge clk);
      while (!engines_hold && rd_ops.size() != 0 && rd_ops[0].at <= cyc && cyc >= rd_free) begin
        op = rd_ops.pop_front();
        rd_engine_busy = 1;
        if (op.at >= 0 && op.at != cyc)
          bench.fail($sformatf("read %h due at %0d presented late", op.addr, op.at));
        araddr  = op.addr;
        arvalid = 1'b1;
        @(posedge clk);
        if (!arready) bench.fail($sformatf("read %h not accepted in its first cycle", op.addr));
        acc = cyc;
        accepted[op.id] = acc;
        @(negedge clk);
        arvalid = 1'b0;
        araddr  = 16'($urandom);
        if (op.predict) bench.model_read(op.addr, op.data, op.resp);
        exp_r.push_back('{cycle: acc + 2, addr: op.addr, resp: op.resp, data: op.data,
                        check: op.check, id: op.id});
        rd_free = acc + 3;
        rd_engine_busy = 0;
      end
    end
  end

  // READY RULES
  // A channel's ready is low in the first cycle after reset and from the cycle after the channel
  // is accepted up to the cycle in which the response of its access is taken, and depends on
  // nothing else.
  bit m_open = 0;  // out of reset since an edge
  bit m_aw_busy = 0;
  bit m_w_busy = 0;
  bit m_ar_busy = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_open    = 0;
      m_aw_busy = 0;
      m_w_busy  = 0;
      m_ar_busy = 0;
    end else begin
      if (awready !== (m_open && !m_aw_busy) || wready !== (m_open && !m_w_busy) ||
          arready !== (m_open && !m_ar_busy)) begin
        bench.fail($sformatf(
                   "awready %b wready %b arready %b, expected %b %b %b",
                   awready,
                   wready,
                   arready,
                   m_open && !m_aw_busy,
                   m_open && !m_w_busy,
                   m_open && !m_ar_busy
                   ));
      end
      m_open = 1;
      if (awvalid && awready) m_aw_busy = 1;
      if (wvalid && wready) m_w_busy = 1;
      if (arvalid && arready) m_ar_busy = 1;
      if (bvalid && bready) begin
        m_aw_busy = 0;
        m_w_busy  = 0;
      end
      if (rvalid && rready) m_ar_busy = 0;
    end
  end

  // RESPONSE CHECKS
  always @(posedge clk) begin
    resp_exp_t e;
    if (rst_n && bvalid && bready) begin
      if (exp_b.size() == 0) bench.fail("write response without a request");
      e = exp_b.pop_front();
      if (e.cycle >= 0 && e.cycle != cyc)
        bench.fail($sformatf("write %h answered at %0d, expected %0d", e.addr, cyc, e.cycle));
      if (e.resp != AnyResp && bresp !== e.resp)
        bench.fail($sformatf("write %h answered %0d, expected %0d", e.addr, bresp, e.resp));
      write_result[e.id] = bresp;
    end
    if (rst_n && rvalid && rready) begin
      if (exp_r.size() == 0) bench.fail("read response without a request");
      e = exp_r.pop_front();
      if (e.cycle >= 0 && e.cycle != cyc)
        bench.fail($sformatf("read %h answered at %0d, expected %0d", e.addr, cyc, e.cycle));
      if (rresp !== e.resp || (e.check && rdata !== e.data)) begin
        bench.fail(
            $sformatf(
            "read %h gave %h resp %0d, expected %h resp %0d", e.addr, rdata, rresp, e.data, e.resp
            ));
      end
      read_result[e.id] = {rresp, rdata};
    end
    if (rst_n && resync_cmd) resync_seen.push_back(cyc);
  end

  // REGISTER OUTPUTS
  always @(negedge clk) begin
    if (rst_n && check_outputs) begin
      if (32'(lane_enable) !== m_lane_enable)
        bench.fail("LANE_ENABLE output differs from the model");
      if (settings_shadow !== bench.settings_of(m_set_shadow))
        bench.fail("shadow settings differ from the model");
    end
  end

  // RESET
  // Nothing may be accepted or valid while reset is asserted
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready)) bench.fail("AXI ready during reset");
    if (!rst_n && (u_csr_spy.u_regs.aw_fire || u_csr_spy.u_regs.w_fire ||
                   u_csr_spy.u_regs.wr_fire || u_csr_spy.u_regs.ar_fire || tbl_wr_en || tbl_rd_en ||
                   u_csr_spy.spy_arm || u_csr_spy.spy_disarm || u_csr_spy.spy_read_in ||
                   u_csr_spy.spy_read_out)) begin
      bench.fail("write, read, table or command enable during reset");
    end
    if (!rst_n) begin
      if (bvalid || rvalid || cal_valid || replay_valid || density_valid || flag_valid || copy_done ||
          copy_now || resync_cmd) begin
        bench.fail("output valid during reset");
      end
    end
  end

  // INGEST
  always @(negedge clk) begin
    event_req_t ev;
    int r;
    int slot;
    commit_apply = 1'b0;
    if (rst_n && check_at == cyc) begin
      if (settings_active !== bench.settings_of(m_set_active))
        bench.fail("active settings differ after T0");
      if (cal_bank !== tb_bank) bench.fail("bank bit differs after T0");
    end
    if (event_reqs.size() != 0 && event_reqs[0].t0 <= cyc) begin
      ev = event_reqs.pop_front();
      if (ev.t0 != cyc) bench.fail("event scheduled in the past");
      commit_apply = bench.start_event(ev);
      check_at = cyc + 1;
    end

    lane_row_valid = 1'b0;
    lane_row.first = 1'($urandom);
    lane_row.last  = 1'($urandom);
    lane_row.phi   = 7'($urandom);
    for (int e = 0; e < NE; e++) lane_row.tower[e] = 16'($urandom);
    lane_row_tag = bench.junk_tag();
    lane_fail_valid = 1'b0;
    lane_fail = NL'($urandom);
    foreach (drives[i]) begin
      slot = (events_started - drives.size() + i) % 2;
      r = cyc - drives[i].t0 - 17;
      if (r >= 0 && r < NP) begin
        lane_row_valid = 1'b1;
        lane_row = drive_rows[slot][r];
        if (r == 0) lane_row_tag = drive_tag[slot];
      end
      if (cyc == drives[i].t0 + drives[i].fail_at) begin
        lane_fail_valid = 1'b1;
        lane_fail = drives[i].lanes;
      end
    end
    while (drives.size() != 0 && cyc >= drives[0].t0 + 88 && cyc >= drives[0].t0 + drives[0].fail_at) begin
      void'(drives.pop_front());
    end
  end

  // STREAM CHECKS
  always @(posedge clk) begin
    cal_exp_t ce;
    rep_exp_t re;
    den_exp_t de;
    if (rst_n && cal_valid) begin
      if (exp_cal.size() == 0) bench.fail("calibrated row without a prediction");
      ce = exp_cal.pop_front();
      if (cyc != ce.cycle)
        bench.fail($sformatf("calibrated row %0d at %0d, expected %0d", ce.row.phi, cyc, ce.cycle));
      if (cal_row !== ce.row) begin
        for (int e = 0; e < NE; e++) begin
          if (cal_row.tower[e] !== ce.row.tower[e]) begin
            bench.fail($sformatf(
                       "calibrated row %0d eta %0d: got sat %0b et %0d, expected sat %0b et %0d",
                       ce.row.phi,
                       e,
                       cal_row.tower[e].sat,
                       cal_row.tower[e].et,
                       ce.row.tower[e].sat,
                       ce.row.tower[e].et
                       ));
          end
        end
        bench.fail($sformatf("calibrated row %0d fields differ", ce.row.phi));
      end
      if (ce.row.first && cal_tag !== ce.tag) bench.fail("calibrated tag differs");
      rows_checked++;
    end
    if (rst_n && replay_valid) begin
      if (exp_rep.size() == 0) bench.fail("replay row without a prediction");
      re = exp_rep.pop_front();
      if (replay_row !== re.row) begin
        for (int e = 0; e < NE; e++) begin
          if (replay_row.raw[e] !== re.row.raw[e] || replay_row.tower[e] !== re.row.tower[e]) begin
            bench.fail($sformatf(
                       "replay index %0d (row %0d) eta %0d: got raw %h sub %h, expected raw %h sub %h",
                       re.index,
                       re.row.phi,
                       e,
                       replay_row.raw[e],
                       replay_row.tower[e],
                       re.row.raw[e],
                       re.row.tower[e]
                       ));
          end
        end
        bench.fail($sformatf(
                   "replay index %0d: got phi %0d index %0d first %0b last %0b",
                   re.index,
                   replay_row.phi,
                   replay_row.index,
                   replay_row.first,
                   replay_row.last
                   ));
      end
      if (cyc > re.t0 + 100 + re.index)
        bench.fail($sformatf("replay index %0d late at T0+%0d", re.index, cyc - re.t0));
      if (re.index == 0) begin
        if (replay_tag !== re.tag) bench.fail("replay tag differs");
        if (replay_offset < 0) replay_offset = cyc - (re.t0 + 20);
        else if (replay_offset != cyc - (re.t0 + 20)) bench.fail("replay latency changed");
      end else if (cyc != last_replay_cycle + 1) begin
        bench.fail($sformatf("gap before replay index %0d", re.index));
      end
      last_replay_cycle = cyc;
      rows_checked++;
    end
    if (rst_n && density_valid) begin
      if (exp_den.size() == 0) bench.fail("density without a prediction");
      de = exp_den.pop_front();
      if (density_offset < 0) density_offset = cyc - de.t0;
      else if (density_offset != cyc - de.t0) bench.fail("density latency changed");
      for (int e = 0; e < NE; e++) begin
        if (density[e] !== de.density[e]) begin
          bench.fail($sformatf(
                     "density ring %0d: got %0d, expected %0d", e, density[e], de.density[e]));
        end
      end
      if (!flag_valid || flag !== de.flag)
        bench.fail($sformatf("pile-up flag %h, expected %h", flag, de.flag));
    end else if (rst_n && flag_valid) begin
      bench.fail("pile-up flag without density");
    end
  end

  // FRAME REPORTS
  always @(negedge clk) begin
    report_log_t                entry;
    cct_frame_report_t          rep;
    logic              [NL-1:0] errs;
    frame_report_valid = 1'b0;
    frame_report = cct_frame_report_t'($bits(cct_frame_report_t)'($urandom));
    lane_err = '0;
    if (report_reqs.size() != 0 && report_reqs[0].cycle <= cyc) begin
      if (report_reqs[0].cycle != cyc) bench.fail("report scheduled in the past");
      rep  = cct_frame_report_t'($bits(cct_frame_report_t)'({$urandom, $urandom}));
      errs = NL'($urandom);
      if (report_reqs[0].full) begin
        rep.clusters = 7'd127;
        rep.jets = 4'd15;
        errs = '1;
      end
      frame_report_valid = report_reqs[0].valid;
      frame_report = rep;
      lane_err = errs;
      entry.cycle = cyc;
      for (int i = 0; i < NumCnt; i++) entry.inc[i] = '0;
      if (report_reqs[0].valid) begin
        entry.inc[0] = 1;
        entry.inc[1] = 64'(rep.dropped);
        entry.inc[2] = 64'(rep.flags.unconverged);
        entry.inc[3] = 64'(rep.flags.seed_overflow);
        entry.inc[4] = 64'(rep.flags.far_drop);
        entry.inc[5] = 64'(rep.resync);
        entry.inc[6] = 64'(rep.clusters);
        entry.inc[CntJets] = 64'(rep.jets);
      end
      for (int k = 0; k < NL; k++) entry.inc[CntLane0+k] = 64'(errs[k]);
      report_log.push_back(entry);
      void'(report_reqs.pop_front());
    end
  end

  // MAIN
  initial begin
    done = 1'b0;
    void'($urandom(Seed));
    bench.phase_reset_and_map();
    bench.phase_strobes();
    bench.phase_bus_order();
    bench.phase_counters();
    bench.phase_immediate_commit();
    bench.phase_locked_events();
    bench.phase_second_reset();
    bench.phase_reset_held_bus();
    bench.sync();
    if (exp_cal.size() != 0 || exp_rep.size() != 0 || exp_den.size() != 0 || event_reqs.size() != 0) begin
      bench.fail($sformatf(
                 "predictions left over: %0d calibrated, %0d replay, %0d density",
                 exp_cal.size(),
                 exp_rep.size(),
                 exp_den.size()
                 ));
    end
    $display("[%s] %0d events, %0d stream rows and %0d bus accesses checked", Name, events_started,
             rows_checked, next_id);
    $display("[%s] towers: %0d masked, %0d raw saturated, %0d clamped high, %0d clamped to zero",
             Name, seen_masked, seen_raw_sat, seen_clamp_high, seen_clamp_zero);
    $display(
        "[%s] rings: %0d failed, %0d with no tower below the cut, %0d with nonzero density; %0d commits applied at T0",
        Name, seen_failed_rings, seen_empty_rings, seen_density, seen_commits);
    $display(
        "[%s] first replay row %0d cycles after the first calibrated row (T0+%0d), density at T0+%0d",
        Name, replay_offset, replay_offset + 20, density_offset);
    $display(
        "[%s] first STATUS poll with COMMIT_PENDING clear: %0d cycles after an immediate commit, T0+%0d after an applied one",
        Name, immediate_clear, applied_clear);
    $display("[%s] %0d reset cycles with every bus channel held valid, no enable fired", Name,
             reset_held_cycles);
    done = 1'b1;
  end

endmodule
