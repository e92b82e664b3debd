// Register and spy unit: AXI4-Lite registers, counters and the input and output spy buffers.
module cct_csr_spy
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumLanes = Cfg.num_lanes
) (
    input logic clk_i,
    input logic rst_ni,

    // Registers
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

    // Spy sources
    input logic     [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input logic     [NumLanes-1:0]                lane_valid_i,
    input logic     [NumLanes-1:0]                lane_accept_i,
    input logic                                   t0_i,
    input cct_tag_t                               t0_tag_i,
    input logic                                   lane_fail_valid_i,
    input logic     [NumLanes-1:0]                lane_fail_i,
    input logic     [OutWidth-1:0]                out_tdata_i,
    input logic                                   out_tvalid_i,
    input logic                                   out_tready_i,
    input logic                                   out_tlast_i,

    // Spy readout
    output logic [SpyWidth-1:0] spy_tdata_o,
    output logic                spy_tvalid_o,
    input  logic                spy_tready_i,
    output logic                spy_tlast_o
);

  localparam int unsigned LaneWords = Cfg.num_phi + 2;
  localparam int unsigned LaneAddrWidth = $clog2(LaneWords);
  localparam int unsigned BeatAddrWidth = $clog2(FrameBeats);
  localparam int unsigned NumHalves = OutWidth / SpyWidth;

  // Status as SPY_STATUS shows it
  typedef struct packed {
    logic read_sel;
    logic reading;
    logic out_dropped;
    logic out_captured;
    logic in_captured;
    logic triggered;
    logic armed;
  } spy_status_t;

  // SIGNALS
  logic                                               spy_arm;
  logic                                               spy_disarm;
  logic                                               spy_read_in;
  logic                                               spy_read_out;
  logic                                               match_enable;
  bcid_t                                              match_bcid;
  spy_status_t                                        status;
  seq_t                                               event_seq;
  bcid_t                                              event_bcid;
  logic        [     NumLanes-1:0]                    fail_mask;
  logic        [     NumLanes-1:0]                    header_mask;

  logic        [     NumLanes-1:0]                    in_wr_en;
  logic        [     NumLanes-1:0][LaneAddrWidth-1:0] in_wr_addr;
  logic        [     NumLanes-1:0][    LaneWidth-1:0] in_wr_data;
  logic        [     NumLanes-1:0]                    in_rd_en;
  logic        [LaneAddrWidth-1:0]                    in_rd_addr;
  logic        [     NumLanes-1:0][    LaneWidth-1:0] in_rd_data;
  logic                                               out_wr_en;
  logic        [BeatAddrWidth-1:0]                    out_wr_addr;
  logic        [     OutWidth-1:0]                    out_wr_data;
  logic        [    NumHalves-1:0]                    out_rd_en;
  logic        [BeatAddrWidth-1:0]                    out_rd_addr;
  logic        [    NumHalves-1:0][     SpyWidth-1:0] out_rd_data;

  // REGISTERS
  cct_csr_spy_regs #(
      .Cfg         (Cfg),
      .spy_status_t(spy_status_t)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .lane_enable_o       (lane_enable_o),
      .resync_o            (resync_o),
      .settings_active_o   (settings_active_o),
      .settings_shadow_o   (settings_shadow_o),
      .commit_pending_o    (commit_pending_o),
      .bank_o              (bank_o),
      .commit_apply_i      (commit_apply_i),
      .copy_now_o          (copy_now_o),
      .copy_done_i         (copy_done_i),
      .tbl_wr_en_o         (tbl_wr_en_o),
      .tbl_wr_addr_o       (tbl_wr_addr_o),
      .tbl_wr_data_o       (tbl_wr_data_o),
      .tbl_wr_strb_o       (tbl_wr_strb_o),
      .tbl_rd_en_o         (tbl_rd_en_o),
      .tbl_rd_addr_o       (tbl_rd_addr_o),
      .tbl_rd_data_i       (tbl_rd_data_i),
      .locked_i            (locked_i),
      .ever_locked_i       (ever_locked_i),
      .resync_active_i     (resync_active_i),
      .phase_i             (phase_i),
      .lane_skew_i         (lane_skew_i),
      .lane_err_i          (lane_err_i),
      .frame_report_valid_i(frame_report_valid_i),
      .frame_report_i      (frame_report_i),
      .spy_arm_o           (spy_arm),
      .spy_disarm_o        (spy_disarm),
      .spy_read_in_o       (spy_read_in),
      .spy_read_out_o      (spy_read_out),
      .spy_match_enable_o  (match_enable),
      .spy_match_bcid_o    (match_bcid),
      .spy_status_i        (status),
      .spy_event_seq_i     (event_seq),
      .spy_event_bcid_i    (event_bcid)
  );

  // CAPTURE
  cct_csr_spy_capture #(
      .Cfg(Cfg)
  ) u_capture (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .arm_i               (spy_arm),
      .disarm_i            (spy_disarm),
      .match_enable_i      (match_enable),
      .match_bcid_i        (match_bcid),
      .lane_data_i         (lane_data_i),
      .lane_valid_i        (lane_valid_i),
      .lane_accept_i       (lane_accept_i),
      .t0_i                (t0_i),
      .t0_tag_i            (t0_tag_i),
      .lane_fail_valid_i   (lane_fail_valid_i),
      .lane_fail_i         (lane_fail_i),
      .out_tvalid_i        (out_tvalid_i),
      .out_tready_i        (out_tready_i),
      .out_tlast_i         (out_tlast_i),
      .out_tdata_i         (out_tdata_i),
      .frame_report_valid_i(frame_report_valid_i),
      .frame_report_i      (frame_report_i),
      .armed_o             (status.armed),
      .triggered_o         (status.triggered),
      .in_captured_o       (status.in_captured),
      .out_captured_o      (status.out_captured),
      .out_dropped_o       (status.out_dropped),
      .event_seq_o         (event_seq),
      .event_bcid_o        (event_bcid),
      .fail_mask_o         (fail_mask),
      .header_mask_o       (header_mask),
      .in_wr_en_o          (in_wr_en),
      .in_wr_addr_o        (in_wr_addr),
      .in_wr_data_o        (in_wr_data),
      .out_wr_en_o         (out_wr_en),
      .out_wr_addr_o       (out_wr_addr),
      .out_wr_data_o       (out_wr_data)
  );

  // BUFFERS
  for (genvar k = 0; k < NumLanes; k++) begin : g_lane
    cct_ram_1r1w #(
        .Depth(LaneWords),
        .Width(LaneWidth)
    ) u_lane_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (in_wr_en[k]),
        .wr_addr_i(in_wr_addr[k]),
        .wr_data_i(in_wr_data[k]),
        .rd_en_i  (in_rd_en[k]),
        .rd_addr_i(in_rd_addr),
        .rd_data_o(in_rd_data[k])
    );
  end

  // Frame buffer in 64-bit halves
  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    cct_ram_1r1w #(
        .Depth(FrameBeats),
        .Width(SpyWidth)
    ) u_frame_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (out_wr_en),
        .wr_addr_i(out_wr_addr),
        .wr_data_i(out_wr_data[SpyWidth*h+:SpyWidth]),
        .rd_en_i  (out_rd_en[h]),
        .rd_addr_i(out_rd_addr),
        .rd_data_o(out_rd_data[h])
    );
  end

  // READOUT
  cct_csr_spy_readout #(
      .Cfg(Cfg)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_in_i    (spy_read_in),
      .read_out_i   (spy_read_out),
      .reading_o    (status.reading),
      .read_sel_o   (status.read_sel),
      .event_seq_i  (event_seq),
      .event_bcid_i (event_bcid),
      .fail_mask_i  (fail_mask),
      .header_mask_i(header_mask),
      .in_rd_en_o   (in_rd_en),
      .in_rd_addr_o (in_rd_addr),
      .in_rd_data_i (in_rd_data),
      .out_rd_en_o  (out_rd_en),
      .out_rd_addr_o(out_rd_addr),
      .out_rd_data_i(out_rd_data),
      .spy_tdata_o  (spy_tdata_o),
      .spy_tvalid_o (spy_tvalid_o),
      .spy_tready_i (spy_tready_i),
      .spy_tlast_o  (spy_tlast_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg) && NumHalves == 2)
    else $fatal(1, "configuration out of range");

  // The reset-time check starts at the second edge of a reset, because a simulator that starts
  // the synchronized reset low sees no edge on it and the flops keep their start-up state until
  // the first clock edge.
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !spy_tvalid_o)
  else $error("spy word offered during reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_wr_en & in_rd_en) == '0)
  else $error("input spy buffer read while it is written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_wr_en && |out_rd_en))
  else $error("output spy buffer read while it is written");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |in_wr_en |-> !status.in_captured)
  else $error("captured input buffer overwritten");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_wr_en |-> !status.out_captured)
  else $error("captured output buffer overwritten");
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.reading && !status.read_sel |->
                   status.in_captured)
  else $error("input buffer read without a capture");
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.read_sel |-> status.out_captured)
  else $error("output buffer read without a capture");
`endif

endmodule
