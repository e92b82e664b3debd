// Top level of the clustering trigger processor.
module cct_top
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk,
    input logic rst_n,

    // Lanes
    input logic [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input logic [NumLanes-1:0]                lane_valid_i,
    input logic [NumLanes-1:0]                lane_start_i,

    // Objects to the global trigger
    output logic [OutWidth-1:0] out_tdata_o,
    output logic                out_tvalid_o,
    input  logic                out_tready_i,
    output logic                out_tlast_o,

    // Spy readout
    output logic [SpyWidth-1:0] spy_tdata_o,
    output logic                spy_tvalid_o,
    input  logic                spy_tready_i,
    output logic                spy_tlast_o,

    // Registers
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready
);

  // ROW TYPES
  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_raw_tower_t [NumEta-1:0] tower;
  } lane_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_tower_t [NumEta-1:0] tower;
  } cal_row_t;

  typedef struct packed {
    logic                     first;
    logic                     last;
    phi_t                     phi;
    logic [RowIndexWidth-1:0] index;
    cct_tower_t [NumEta-1:0]  tower;  // subtracted
    cct_tower_t [NumEta-1:0]  raw;    // unsubtracted
  } replay_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } label_row_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

  typedef struct packed {
    logic                     first;
    logic                     last;
    phi_t                     phi;
    logic [RowIndexWidth-1:0] index;
    cct_label_t [NumEta-1:0]  tower;
  } final_row_t;

  // RESET
  logic rst_sync_n;

  cct_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // REGISTER UNIT SIGNALS
  logic              [      NumLanes-1:0]                    lane_enable;
  logic                                                      resync_cmd;
  cct_settings_t                                             settings_active;
  cct_settings_t                                             settings_shadow;
  logic                                                      commit_pending;
  logic                                                      cal_bank;
  logic                                                      commit_apply;
  logic                                                      copy_now;
  logic                                                      copy_done;
  logic                                                      tbl_wr_en;
  logic              [TableAddrWidth-1:0]                    tbl_wr_addr;
  logic              [              31:0]                    tbl_wr_data;
  logic              [               3:0]                    tbl_wr_strb;
  logic                                                      tbl_rd_en;
  logic              [TableAddrWidth-1:0]                    tbl_rd_addr;
  logic              [              31:0]                    tbl_rd_data;
  logic                                                      locked;
  logic                                                      ever_locked;
  logic                                                      resync_active;
  logic              [    PhaseWidth-1:0]                    phase;
  logic              [      NumLanes-1:0][LaneSkewWidth-1:0] lane_skew;
  logic              [      NumLanes-1:0]                    lane_err;
  logic              [      NumLanes-1:0]                    lane_accept;
  logic                                                      frame_report_valid;
  cct_frame_report_t                                         frame_report;

  // STREAMS
  logic                                                      t0;
  cct_tag_t                                                  t0_tag;

  logic                                                      lane_row_valid;
  lane_row_t                                                 lane_row;
  cct_tag_t                                                  lane_row_tag;
  logic                                                      lane_fail_valid;
  logic              [      NumLanes-1:0]                    lane_fail;

  logic                                                      cal_valid;
  cal_row_t                                                  cal_row;
  cct_tag_t                                                  cal_tag;

  logic                                                      replay_valid;
  replay_row_t                                               replay_row;
  cct_tag_t                                                  replay_tag;
  logic                                                      density_valid;
  logic              [        NumEta-1:0][      EtWidth-1:0] density;

  logic                                                      seed_valid;
  label_row_t                                                seed_row;
  cct_tag_t                                                  seed_tag;
  logic                                                      delay_valid;
  delay_row_t                                                delay_row;

  localparam int unsigned NumPasses = 4;
  logic [NumPasses:0] pass_valid;
  label_row_t [NumPasses:0] pass_row;
  cct_tag_t [NumPasses:0] pass_tag;
  label_row_t [NumPasses:0] pass_seam;

  logic final_valid;
  final_row_t final_row;
  cct_tag_t final_tag;

  logic clusters_valid;
  cct_cluster_entry_t [MaxSeeds-1:0] clusters;
  logic [ClusterCountWidth-1:0] cluster_count;
  logic [FullSumWidth-1:0] total_et;
  logic [FullSumWidth-1:0] unclustered_et;
  cct_tag_t clusters_tag;

  logic jets_valid;
  cct_jet_entry_t [NumJets-1:0] jets;
  logic [JetCountWidth-1:0] jet_count;
  cct_tag_t jets_tag;

  logic sums_valid;
  cct_sums_t sums;
  cct_tag_t sums_tag;

  logic [NumFlagSources-1:0] flag_valid;
  cct_flag_report_t [NumFlagSources-1:0] flag;

  // REGISTERS
  cct_csr_spy #(
      .Cfg(Cfg)
  ) u_csr_spy (
      .clk_i               (clk),
      .rst_ni              (rst_sync_n),
      .s_axil_awaddr_i     (s_axil_awaddr),
      .s_axil_awvalid_i    (s_axil_awvalid),
      .s_axil_awready_o    (s_axil_awready),
      .s_axil_wdata_i      (s_axil_wdata),
      .s_axil_wstrb_i      (s_axil_wstrb),
      .s_axil_wvalid_i     (s_axil_wvalid),
      .s_axil_wready_o     (s_axil_wready),
      .s_axil_bresp_o      (s_axil_bresp),
      .s_axil_bvalid_o     (s_axil_bvalid),
      .s_axil_bready_i     (s_axil_bready),
      .s_axil_araddr_i     (s_axil_araddr),
      .s_axil_arvalid_i    (s_axil_arvalid),
      .s_axil_arready_o    (s_axil_arready),
      .s_axil_rdata_o      (s_axil_rdata),
      .s_axil_rresp_o      (s_axil_rresp),
      .s_axil_rvalid_o     (s_axil_rvalid),
      .s_axil_rready_i     (s_axil_rready),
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
      .lane_data_i         (lane_data_i),
      .lane_valid_i        (lane_valid_i),
      .lane_accept_i       (lane_accept),
      .t0_i                (t0),
      .t0_tag_i            (t0_tag),
      .lane_fail_valid_i   (lane_fail_valid),
      .lane_fail_i         (lane_fail),
      .out_tdata_i         (out_tdata_o),
      .out_tvalid_i        (out_tvalid_o),
      .out_tready_i        (out_tready_i),
      .out_tlast_i         (out_tlast_o),
      .spy_tdata_o         (spy_tdata_o),
      .spy_tvalid_o        (spy_tvalid_o),
      .spy_tready_i        (spy_tready_i),
      .spy_tlast_o         (spy_tlast_o)
  );

  // INGEST
  cct_ingest #(
      .Cfg  (Cfg),
      .row_t(lane_row_t)
  ) u_ingest (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .lane_data_i      (lane_data_i),
      .lane_valid_i     (lane_valid_i),
      .lane_start_i     (lane_start_i),
      .lane_enable_i    (lane_enable),
      .resync_i         (resync_cmd),
      .settings_active_i(settings_active),
      .settings_shadow_i(settings_shadow),
      .commit_pending_i (commit_pending),
      .bank_i           (cal_bank),
      .commit_apply_o   (commit_apply),
      .locked_o         (locked),
      .ever_locked_o    (ever_locked),
      .resync_active_o  (resync_active),
      .phase_o          (phase),
      .lane_skew_o      (lane_skew),
      .lane_err_o       (lane_err),
      .lane_accept_o    (lane_accept),
      .t0_o             (t0),
      .t0_tag_o         (t0_tag),
      .row_valid_o      (lane_row_valid),
      .row_o            (lane_row),
      .row_tag_o        (lane_row_tag),
      .lane_fail_valid_o(lane_fail_valid),
      .lane_fail_o      (lane_fail),
      .flag_valid_o     (flag_valid[0]),
      .flag_o           (flag[0])
  );

  // CALIBRATION
  cct_calib #(
      .Cfg      (Cfg),
      .in_row_t (lane_row_t),
      .out_row_t(cal_row_t)
  ) u_calib (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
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

  // PILE-UP
  cct_pileup #(
      .Cfg      (Cfg),
      .in_row_t (cal_row_t),
      .out_row_t(replay_row_t)
  ) u_pileup (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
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
      .flag_valid_o     (flag_valid[1]),
      .flag_o           (flag[1])
  );

  // SEEDS
  cct_seed #(
      .Cfg        (Cfg),
      .in_row_t   (replay_row_t),
      .out_row_t  (label_row_t),
      .delay_row_t(delay_row_t)
  ) u_seed (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
      .in_valid_i   (replay_valid),
      .in_row_i     (replay_row),
      .in_tag_i     (replay_tag),
      .out_valid_o  (seed_valid),
      .out_row_o    (seed_row),
      .out_tag_o    (seed_tag),
      .delay_valid_o(delay_valid),
      .delay_row_o  (delay_row),
      .flag_valid_o (flag_valid[2]),
      .flag_o       (flag[2])
  );

  // SWEEPS
  assign pass_valid[0] = seed_valid;
  assign pass_row[0]   = seed_row;
  assign pass_tag[0]   = seed_tag;
  assign pass_seam[0]  = '0;

  for (genvar pass = 0; pass < NumPasses; pass++) begin : g_pass
    cct_sweep #(
        .Cfg      (Cfg),
        .row_t    (label_row_t),
        .Forward  (pass % 2 == 0),
        .BreakRow (sweep_break(pass)),
        .NextBreak(sweep_break(pass + 1)),
        .UseSeam  (pass != 0),
        .Buffered (pass != NumPasses - 1)
    ) u_sweep (
        .clk_i      (clk),
        .rst_ni     (rst_sync_n),
        .in_valid_i (pass_valid[pass]),
        .in_row_i   (pass_row[pass]),
        .in_tag_i   (pass_tag[pass]),
        .in_seam_i  (pass_seam[pass]),
        .out_valid_o(pass_valid[pass+1]),
        .out_row_o  (pass_row[pass+1]),
        .out_tag_o  (pass_tag[pass+1]),
        .out_seam_o (pass_seam[pass+1])
    );
  end

  // QUEUE
  cct_queue #(
      .Cfg      (Cfg),
      .BreakRow (sweep_break(NumPasses - 1)),
      .Deadline (QueueDeadline),
      .in_row_t (label_row_t),
      .out_row_t(final_row_t)
  ) u_queue (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .in_valid_i  (pass_valid[NumPasses]),
      .in_row_i    (pass_row[NumPasses]),
      .in_tag_i    (pass_tag[NumPasses]),
      .out_valid_o (final_valid),
      .out_row_o   (final_row),
      .out_tag_o   (final_tag),
      .flag_valid_o(flag_valid[3]),
      .flag_o      (flag[3])
  );

  // SPLIT AND PROPERTIES
  cct_cluster #(
      .Cfg        (Cfg),
      .final_row_t(final_row_t),
      .delay_row_t(delay_row_t)
  ) u_cluster (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .delay_valid_i   (delay_valid),
      .delay_row_i     (delay_row),
      .final_valid_i   (final_valid),
      .final_row_i     (final_row),
      .final_tag_i     (final_tag),
      .clusters_valid_o(clusters_valid),
      .clusters_o      (clusters),
      .cluster_count_o (cluster_count),
      .total_et_o      (total_et),
      .unclustered_et_o(unclustered_et),
      .clusters_tag_o  (clusters_tag),
      .flag_valid_o    (flag_valid[4]),
      .flag_o          (flag[4])
  );

  // JETS
  cct_jet #(
      .Cfg     (Cfg),
      .in_row_t(replay_row_t)
  ) u_jet (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .in_valid_i     (replay_valid),
      .in_row_i       (replay_row),
      .in_tag_i       (replay_tag),
      .density_valid_i(density_valid),
      .density_i      (density),
      .jets_valid_o   (jets_valid),
      .jets_o         (jets),
      .jet_count_o    (jet_count),
      .jets_tag_o     (jets_tag)
  );

  // ENERGY SUMS
  cct_sums #(
      .Cfg     (Cfg),
      .in_row_t(replay_row_t)
  ) u_sums (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .in_valid_i  (replay_valid),
      .in_row_i    (replay_row),
      .in_tag_i    (replay_tag),
      .jets_valid_i(jets_valid),
      .jets_i      (jets),
      .jets_tag_i  (jets_tag),
      .sums_valid_o(sums_valid),
      .sums_o      (sums),
      .sums_tag_o  (sums_tag)
  );

  // SORT AND OUTPUT
  cct_sort_out #(
      .Cfg(Cfg)
  ) u_sort_out (
      .clk_i               (clk),
      .rst_ni              (rst_sync_n),
      .t0_i                (t0),
      .t0_tag_i            (t0_tag),
      .clusters_valid_i    (clusters_valid),
      .clusters_i          (clusters),
      .cluster_count_i     (cluster_count),
      .total_et_i          (total_et),
      .unclustered_et_i    (unclustered_et),
      .clusters_tag_i      (clusters_tag),
      .jets_valid_i        (jets_valid),
      .jets_i              (jets),
      .jet_count_i         (jet_count),
      .jets_tag_i          (jets_tag),
      .sums_valid_i        (sums_valid),
      .sums_i              (sums),
      .sums_tag_i          (sums_tag),
      .flag_valid_i        (flag_valid),
      .flag_i              (flag),
      .out_tdata_o         (out_tdata_o),
      .out_tvalid_o        (out_tvalid_o),
      .out_tready_i        (out_tready_i),
      .out_tlast_o         (out_tlast_o),
      .frame_report_valid_o(frame_report_valid),
      .frame_report_o      (frame_report)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  // Event order at unit boundaries
  localparam int unsigned NumStreams = 11;
  localparam int unsigned ClusterStream = 9;
  localparam int unsigned GapWidth = $clog2(Cfg.slot_cycles + 1);

  logic [NumStreams-1:0] stream_first;
  seq_t [NumStreams-1:0] stream_seq;

  always_comb begin
    stream_first[0] = lane_row_valid && lane_row.first;
    stream_seq[0]   = lane_row_tag.seq;
    stream_first[1] = cal_valid && cal_row.first;
    stream_seq[1]   = cal_tag.seq;
    stream_first[2] = replay_valid && replay_row.first;
    stream_seq[2]   = replay_tag.seq;
    stream_first[3] = seed_valid && seed_row.first;
    stream_seq[3]   = seed_tag.seq;
    for (int pass = 1; pass <= int'(NumPasses); pass++) begin
      stream_first[3+pass] = pass_valid[pass] && pass_row[pass].first;
      stream_seq[3+pass]   = pass_tag[pass].seq;
    end
    stream_first[8]  = final_valid && final_row.first;
    stream_seq[8]    = final_tag.seq;
    stream_first[9]  = clusters_valid;
    stream_seq[9]    = clusters_tag.seq;
    stream_first[10] = t0;
    stream_seq[10]   = t0_tag.seq;
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_order
    logic                seen_q;
    seq_t                seq_q;
    logic [GapWidth-1:0] gap_q;  // cycles since the last first row, saturating at one slot

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        seen_q <= 1'b0;
        seq_q  <= '0;
        gap_q  <= GapWidth'(Cfg.slot_cycles);
      end else if (stream_first[stream]) begin
        seen_q <= 1'b1;
        seq_q  <= stream_seq[stream];
        gap_q  <= GapWidth'(1);
      end else if (gap_q < GapWidth'(Cfg.slot_cycles)) begin
        gap_q <= gap_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_sync_n)
        stream_first[stream] && seen_q |-> stream_seq[stream] == seq_q + 1'b1)
    else $error("stream %0d: event %0d follows event %0d", stream, stream_seq[stream], seq_q);

    // The properties finish an event after a data-dependent number of cycles, so the cluster
    // stream is checked for order only.
    if (stream != ClusterStream) begin : g_gap
      assert property (@(posedge clk) disable iff (!rst_sync_n)
          stream_first[stream] |-> gap_q == GapWidth'(Cfg.slot_cycles))
      else $error("stream %0d: first rows %0d cycles apart", stream, gap_q);
    end
  end

  // Schedule
  // Every stream but the clusters starts its event a fixed number of cycles after that event's
  // T0. Events start 90 cycles apart and the last stream starts within five slots, so eight T0
  // cycles are kept, by sequence number.
  localparam int unsigned ScheduleSlots = 8;
  localparam int unsigned SlotWidth = $clog2(ScheduleSlots);
  localparam int unsigned CycleWidth = 32;
  localparam int unsigned FixedStreams = ClusterStream;  // the streams ahead of the clusters
  localparam int unsigned JetsStream = FixedStreams;
  localparam int unsigned SumsStream = FixedStreams + 1;
  localparam int unsigned ScheduleStreams = FixedStreams + 2;
  localparam int unsigned ScheduleOffset[ScheduleStreams] = '{
      17,
      20,
      97,
      108,
      152,
      193,
      234,
      237,
      418,
      199,
      202
  };

  logic [     CycleWidth-1:0]                 schedule_cycle_q;
  logic [  ScheduleSlots-1:0][CycleWidth-1:0] schedule_t0_q;
  logic [  ScheduleSlots-1:0]                 schedule_seen_q;
  logic [ScheduleStreams-1:0]                 schedule_first;
  logic [ScheduleStreams-1:0][ SlotWidth-1:0] schedule_slot;
  logic [ScheduleStreams-1:0][CycleWidth-1:0] schedule_since;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      schedule_cycle_q <= '0;
      schedule_seen_q  <= '0;
    end else begin
      schedule_cycle_q <= schedule_cycle_q + 1'b1;
      if (t0) begin
        schedule_t0_q[t0_tag.seq[SlotWidth-1:0]]   <= schedule_cycle_q;
        schedule_seen_q[t0_tag.seq[SlotWidth-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < int'(FixedStreams); stream++) begin
      schedule_first[stream] = stream_first[stream];
      schedule_slot[stream]  = stream_seq[stream][SlotWidth-1:0];
    end
    schedule_first[JetsStream] = jets_valid;
    schedule_slot[JetsStream]  = jets_tag.seq[SlotWidth-1:0];
    schedule_first[SumsStream] = sums_valid;
    schedule_slot[SumsStream]  = sums_tag.seq[SlotWidth-1:0];
    for (int stream = 0; stream < int'(ScheduleStreams); stream++) begin
      schedule_since[stream] = schedule_cycle_q - schedule_t0_q[schedule_slot[stream]];
    end
  end

  for (genvar stream = 0; stream < ScheduleStreams; stream++) begin : g_schedule
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        schedule_first[stream] && schedule_seen_q[schedule_slot[stream]]
        |-> schedule_since[stream] == CycleWidth'(ScheduleOffset[stream]))
    else $error("stream %0d starts %0d cycles after its T0", stream, schedule_since[stream]);
  end

  // Corner-case covers
  function automatic bit row_saturated(cct_tower_t [NumEta-1:0] row);
    for (int e = 0; e < NumEta; e++) begin
      if (row[e].sat) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A label that reaches from phi 71 to the adjacent tower in phi 0 belongs to a cluster that
  // wraps the seam. The queue readout sends the halo row 71 just before row 0.
  function automatic bit labels_meet(cct_label_t [NumEta-1:0] above, cct_label_t [NumEta-1:0] row);
    for (int e = 0; e < NumEta; e++) begin
      for (int d = -1; d <= 1; d++) begin
        if (e + d >= 0 && e + d < int'(NumEta) && above[e].valid && row[e+d].valid &&
            above[e].id == row[e+d].id) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  logic                    prev_final_valid;
  phi_t                    prev_final_phi;
  cct_label_t [NumEta-1:0] prev_final_labels;

  always_ff @(posedge clk) begin
    prev_final_valid  <= final_valid;
    prev_final_phi    <= final_row.phi;
    prev_final_labels <= final_row.tower;
  end

  logic seam_meet;
  logic seam_labels_meet;
  logic cal_saturated;

  assign seam_meet = labels_meet(prev_final_labels, final_row.tower);
  assign seam_labels_meet = final_valid && prev_final_valid && final_row.phi == '0 &&
      prev_final_phi == phi_t'(NumPhi - 1) && seam_meet;
  assign cal_saturated = cal_valid && row_saturated(cal_row.tower);

  cover_seam_cluster :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seam_labels_meet);
  cover_budget_exhausted :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      flag_valid[3] && flag[3].flags.unconverged);
  cover_seed_overflow :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      flag_valid[2] && flag[2].flags.seed_overflow);
  cover_saturated_tower :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cal_saturated);
  cover_lane_failure :
  cover property (@(posedge clk) disable iff (!rst_sync_n) lane_fail_valid && |lane_fail);
  cover_frame_dropped :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      frame_report_valid && frame_report.dropped);
  cover_spy_backpressure :
  cover property (@(posedge clk) disable iff (!rst_sync_n) spy_tvalid_o && !spy_tready_i);
  cover_commit_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_sync_n) commit_apply && t0);
`endif

endmodule
