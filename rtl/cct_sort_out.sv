// Cluster sorting, frame assembly with jets and sums, and output stream at a fixed latency from T0.
module cct_sort_out
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    // Fewer clusters only for a layout at reduced size, a power of two
    parameter int unsigned NumClusters = MaxSeeds
) (
    input logic clk_i,
    input logic rst_ni,

    // Event timing
    input logic     t0_i,
    /* verilator lint_off UNUSEDSIGNAL */  // settings and bank in the tags belong to other units
    input cct_tag_t t0_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Clusters of one event
    input logic                                       clusters_valid_i,
    input cct_cluster_entry_t [      NumClusters-1:0] clusters_i,
    input logic               [ClusterCountWidth-1:0] cluster_count_i,
    input logic               [     FullSumWidth-1:0] total_et_i,
    input logic               [     FullSumWidth-1:0] unclustered_et_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the event number of this tag is checked
    input cct_tag_t                                   clusters_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Jets and sums
    input logic                               jets_valid_i,
    input cct_jet_entry_t [      NumJets-1:0] jets_i,
    input logic           [JetCountWidth-1:0] jet_count_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the event numbers of these tags are used
    input cct_tag_t                           jets_tag_i,
    input logic                               sums_valid_i,
    input cct_sums_t                          sums_i,
    input cct_tag_t                           sums_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flags raised after the tag
    input logic             [NumFlagSources-1:0] flag_valid_i,
    input cct_flag_report_t [NumFlagSources-1:0] flag_i,

    // Stream to the global trigger
    output logic [OutWidth-1:0] out_tdata_o,
    output logic                out_tvalid_o,
    input  logic                out_tready_i,
    output logic                out_tlast_o,

    // Counter updates
    output logic              frame_report_valid_o,
    output cct_frame_report_t frame_report_o
);

  // PARAMETERS
  localparam int unsigned KeyWidth = 1 + FullSumWidth + LabelWidth;
  localparam int unsigned LayersPerStage = 2;  // two compare layers meet 2.5 ns with margin
  localparam int unsigned NumSlots = 1 << SlotIndexWidth;
  localparam int unsigned PendingWidth = SlotIndexWidth + 1;
  localparam int unsigned TimerWidth = $clog2(Cfg.latency + 1);
  localparam int unsigned FifoDepth = 2 * FrameBeats;
  localparam int unsigned FifoLevelWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BeatWidth = $clog2(FrameBeats);
  localparam int unsigned PairWidth = $clog2(ClusterBeats);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned FirstClusterBeat = 2;
  localparam int unsigned FirstJetBeat = FirstClusterBeat + ClusterBeats;
  localparam int unsigned JetBits = $bits(cct_jet_t);

  // TYPES
  typedef logic [KeyWidth-1:0] sort_key_t;

  typedef struct packed {
    logic      valid;
    label_id_t label;
  } rank_t;

  typedef struct packed {
    logic [TimerWidth-1:0] due;     // timer value one cycle before the first beat
    seq_t                  seq;
    bcid_t                 bcid;
    logic                  resync;
  } pending_t;

  typedef struct packed {
    logic [7:0]  marker;
    logic [64:0] zero;
    logic [3:0]  jets;
    logic [6:0]  clusters;
    logic        dropped;
    logic        resync;
    logic        sat;
    logic        far_drop;
    logic        unconverged;
    logic        seed_overflow;
    lane_mask_t  lane_fail;
    seq_t        seq;
    bcid_t       bcid;
  } header_beat_t;

  typedef struct packed {
    logic [35:0]             zero;
    logic [9:0]              met_angle;
    logic [15:0]             met;
    logic [15:0]             ht;
    logic [FullSumWidth-1:0] unclustered;
    logic [FullSumWidth-1:0] total;
  } sums_beat_t;

  // RELEASE TIMER
  logic     [    TimerWidth-1:0] timer_q;
  pending_t                      pending_q       [NumSlots];
  logic     [SlotIndexWidth-1:0] pending_head_q;
  logic     [SlotIndexWidth-1:0] pending_tail_q;
  logic     [  PendingWidth-1:0] pending_count_q;
  pending_t                      release_entry;
  logic                          release_now;

  assign release_entry = pending_q[pending_head_q];
  assign release_now   = pending_count_q != '0 && release_entry.due == timer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q         <= '0;
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
      if (t0_i) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (release_now) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      pending_count_q <= pending_count_q + PendingWidth'(t0_i) - PendingWidth'(release_now);
    end
  end

  always_ff @(posedge clk_i) begin
    if (t0_i) begin
      pending_q[pending_tail_q] <= '{
          due: timer_q + TimerWidth'(Cfg.latency - 1),
          seq: t0_tag_i.seq,
          bcid: t0_tag_i.bcid,
          resync: t0_tag_i.resync
      };
    end
  end

  // FLAG STORE
  cct_flags_t                      flag_store_q  [NumSlots];
  cct_flags_t                      flag_incoming [NumSlots];
  logic       [SlotIndexWidth-1:0] release_slot;
  cct_flags_t                      release_flags;

  assign release_slot = release_entry.seq[SlotIndexWidth-1:0];

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      flag_incoming[slot] = '0;
      for (int unsigned source = 0; source < NumFlagSources; source++) begin
        if (flag_valid_i[source] && flag_i[source].slot == SlotIndexWidth'(slot)) begin
          flag_incoming[slot] = flag_incoming[slot] | flag_i[source].flags;
        end
      end
    end
  end

  // A report that arrives in the release cycle still reaches the header.
  assign release_flags = flag_store_q[release_slot] | flag_incoming[release_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        flag_store_q[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (release_now && release_slot == SlotIndexWidth'(slot)) begin
          flag_store_q[slot] <= '0;
        end else begin
          flag_store_q[slot] <= flag_store_q[slot] | flag_incoming[slot];
        end
      end
    end
  end

  // JET AND SUM STORE
  // Jets and sums arrive hundreds of cycles before their frame and are kept by event number
  // modulo 8, like the flags. One RAM word holds the twelve jets of an event.
  cct_jet_t  [       NumJets-1:0] jets_clean;
  logic      [      NumSlots-1:0] jets_loaded_q;
  seq_t                           jets_seq_q    [NumSlots];
  logic      [ JetCountWidth-1:0] jets_count_q  [NumSlots];
  logic      [      NumSlots-1:0] sums_loaded_q;
  seq_t                           sums_seq_q    [NumSlots];
  cct_sums_t                      sums_q        [NumSlots];
  logic      [SlotIndexWidth-1:0] jets_slot;
  logic      [SlotIndexWidth-1:0] sums_slot;
  logic                           jets_present;
  logic                           sums_present;

  assign jets_slot = jets_tag_i.seq[SlotIndexWidth-1:0];
  assign sums_slot = sums_tag_i.seq[SlotIndexWidth-1:0];
  assign jets_present = jets_loaded_q[release_slot] && jets_seq_q[release_slot] == release_entry.seq;
  assign sums_present = sums_loaded_q[release_slot] && sums_seq_q[release_slot] == release_entry.seq;

  always_comb begin
    for (int unsigned jet = 0; jet < NumJets; jet++) begin
      jets_clean[jet] = '0;
      if (jets_i[jet].obj.valid) begin
        jets_clean[jet]          = jets_i[jet].obj;
        jets_clean[jet].reserved = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jets_loaded_q <= '0;
      sums_loaded_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (jets_valid_i && jets_slot == SlotIndexWidth'(slot)) begin
          jets_loaded_q[slot] <= 1'b1;
        end else if (release_now && release_slot == SlotIndexWidth'(slot)) begin
          jets_loaded_q[slot] <= 1'b0;
        end
        if (sums_valid_i && sums_slot == SlotIndexWidth'(slot)) begin
          sums_loaded_q[slot] <= 1'b1;
        end else if (release_now && release_slot == SlotIndexWidth'(slot)) begin
          sums_loaded_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jets_valid_i) begin
      jets_seq_q[jets_slot]   <= jets_tag_i.seq;
      jets_count_q[jets_slot] <= jet_count_i;
    end
    if (sums_valid_i) begin
      sums_seq_q[sums_slot] <= sums_tag_i.seq;
      sums_q[sums_slot]     <= sums_i;
    end
  end

  logic                       jets_read;
  logic [ SlotIndexWidth-1:0] jets_read_slot;
  logic [NumJets*JetBits-1:0] jets_read_data;

  cct_ram_1r1w #(
      .Depth(NumSlots),
      .Width(NumJets * JetBits)
  ) u_jet_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (jets_valid_i),
      .wr_addr_i(jets_slot),
      .wr_data_i(jets_clean),
      .rd_en_i  (jets_read),
      .rd_addr_i(jets_read_slot),
      .rd_data_o(jets_read_data)
  );

  // CLUSTER CAPTURE
  cct_cluster_t [      NumClusters-1:0] hold_q;
  logic                                 capture_bank;
  logic                                 hold_busy_q;
  seq_t                                 bank_seq_q        [NumBanks];
  logic         [ClusterCountWidth-1:0] bank_count_q      [NumBanks];
  logic         [     FullSumWidth-1:0] bank_total_q      [NumBanks];
  logic         [     FullSumWidth-1:0] bank_unclustered_q[NumBanks];
  logic         [         NumBanks-1:0] bank_loaded_q;
  logic         [         NumBanks-1:0] bank_ready_q;
  logic         [         NumBanks-1:0] bank_clear;

  assign capture_bank = clusters_tag_i.seq[0];

  always_ff @(posedge clk_i) begin
    if (clusters_valid_i) begin
      for (int unsigned index = 0; index < NumClusters; index++) begin
        hold_q[index] <= clusters_i[index].obj;
      end
      bank_seq_q[capture_bank]         <= clusters_tag_i.seq;
      bank_count_q[capture_bank]       <= cluster_count_i;
      bank_total_q[capture_bank]       <= total_et_i;
      bank_unclustered_q[capture_bank] <= unclustered_et_i;
    end
  end

  // SORT
  // Keys are unique because the own label is part of them, so ties resolve to the lower label.
  sort_key_t [NumClusters-1:0] sort_keys;
  sort_key_t [NumClusters-1:0] sorted_keys;
  logic                        sorted_valid;

  always_comb begin
    for (int unsigned index = 0; index < NumClusters; index++) begin
      if (clusters_i[index].obj.valid) begin
        sort_keys[index] = {1'b1, clusters_i[index].full_et, ~label_id_t'(index)};
      end else begin
        sort_keys[index] = {1'b0, FullSumWidth'(0), ~label_id_t'(index)};
      end
    end
  end

  cct_sort_out_bitonic #(
      .NumItems      (NumClusters),
      .KeyWidth      (KeyWidth),
      .LayersPerStage(LayersPerStage)
  ) u_bitonic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(clusters_valid_i),
      .keys_i (sort_keys),
      .valid_o(sorted_valid),
      .keys_o (sorted_keys)
  );

  // GATHER
  rank_t        [NumClusters-1:0] order_q;
  logic                           gather_active_q;
  logic         [  PairWidth-1:0] gather_pair_q;
  logic                           gather_bank_q;
  cct_cluster_t [            1:0] gather_objects;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      gather_objects[side] = '0;
      if (order_q[side].valid) begin
        gather_objects[side]          = hold_q[order_q[side].label];
        gather_objects[side].reserved = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_active_q <= 1'b0;
      gather_pair_q   <= '0;
      gather_bank_q   <= 1'b0;
      hold_busy_q     <= 1'b0;
    end else begin
      if (clusters_valid_i) begin
        gather_bank_q <= capture_bank;
        hold_busy_q   <= 1'b1;
      end
      if (sorted_valid) begin
        gather_active_q <= 1'b1;
        gather_pair_q   <= '0;
      end else if (gather_active_q) begin
        gather_pair_q <= gather_pair_q + 1'b1;
        if (gather_pair_q == PairWidth'(ClusterBeats - 1)) begin
          gather_active_q <= 1'b0;
          hold_busy_q     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sorted_valid) begin
      for (int unsigned rank = 0; rank < NumClusters; rank++) begin
        order_q[rank] <= '{
            valid: sorted_keys[rank][KeyWidth-1],
            label: ~sorted_keys[rank][LabelWidth-1:0]
        };
      end
    end else if (gather_active_q) begin
      order_q <= order_q >> (2 * $bits(rank_t));
    end
  end

  // BANK STATE
  // A bank is ready once its gather has started, since the builder reads each beat after it is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_loaded_q <= '0;
      bank_ready_q  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (clusters_valid_i && capture_bank == bank[0]) begin
          bank_loaded_q[bank] <= 1'b1;
          bank_ready_q[bank]  <= 1'b0;
        end else begin
          if (bank_clear[bank]) begin
            bank_loaded_q[bank] <= 1'b0;
          end
          if (sorted_valid && gather_bank_q == bank[0]) begin
            bank_ready_q[bank] <= 1'b1;
          end else if (bank_clear[bank]) begin
            bank_ready_q[bank] <= 1'b0;
          end
        end
      end
    end
  end

  // FRAME RAM
  logic                frame_read;
  logic [ PairWidth:0] frame_read_addr;
  logic [OutWidth-1:0] frame_read_data;

  cct_ram_1r1w #(
      .Depth(NumBanks * ClusterBeats),
      .Width(OutWidth)
  ) u_frame_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (gather_active_q),
      .wr_addr_i({gather_bank_q, gather_pair_q}),
      .wr_data_i({gather_objects[1], gather_objects[0]}),
      .rd_en_i  (frame_read),
      .rd_addr_i(frame_read_addr),
      .rd_data_o(frame_read_data)
  );

  // RELEASE DECISION
  // The decision is made one cycle before T0 + L so that the header is in the output register then.
  logic                              release_bank;
  logic                              release_present;
  logic                              release_accept;
  logic         [FifoLevelWidth-1:0] fifo_level;
  logic                              dropped_since_q;
  header_beat_t                      header;

  assign release_bank = release_entry.seq[0];
  assign release_present = bank_loaded_q[release_bank] && bank_ready_q[release_bank] &&
      bank_seq_q[release_bank] == release_entry.seq;
  assign release_accept = fifo_level <= FifoLevelWidth'(FifoDepth - FrameBeats);

  always_comb begin
    header               = '0;
    header.marker        = FrameMarker;
    header.clusters      = release_present ? bank_count_q[release_bank] : '0;
    header.jets          = jets_present ? jets_count_q[release_slot] : '0;
    header.dropped       = dropped_since_q;
    header.resync        = release_entry.resync;
    header.sat           = release_flags.sat;
    header.far_drop      = release_flags.far_drop;
    header.unconverged   = release_flags.unconverged;
    header.seed_overflow = release_flags.seed_overflow;
    header.lane_fail     = release_flags.lane_fail;
    header.seq           = release_entry.seq;
    header.bcid          = release_entry.bcid;
  end

  // FRAME BUILDER
  logic                            build_active_q;
  logic       [     BeatWidth-1:0] build_beat_q;
  logic                            build_bank_q;
  logic                            build_present_q;
  logic                            build_jets_q;  // the event's jets were present at release
  logic       [SlotIndexWidth-1:0] build_slot_q;
  cct_sums_t                       build_sums_q;
  logic                            build_last;
  sums_beat_t                      sums;
  logic       [      OutWidth-1:0] build_data;
  logic                            push;
  logic       [        OutWidth:0] push_data;

  assign build_last = build_beat_q == BeatWidth'(FrameBeats - 1);

  always_comb begin
    sums = '0;
    if (build_present_q) begin
      sums.total       = bank_total_q[build_bank_q];
      sums.unclustered = bank_unclustered_q[build_bank_q];
    end
    sums.ht        = build_sums_q.ht;
    sums.met       = build_sums_q.met;
    sums.met_angle = build_sums_q.met_angle;
  end

  always_comb begin
    build_data = '0;
    if (build_beat_q == BeatWidth'(1)) begin
      build_data = sums;
    end else if (build_present_q && build_beat_q >= BeatWidth'(FirstClusterBeat) &&
                 build_beat_q < BeatWidth'(FirstJetBeat)) begin
      build_data = frame_read_data;
    end else if (build_jets_q) begin
      for (int unsigned pair = 0; pair < JetBeats; pair++) begin
        if (build_beat_q == BeatWidth'(FirstJetBeat + pair)) begin
          build_data = jets_read_data[OutWidth*pair+:OutWidth];
        end
      end
    end
  end

  // The jets of the event are read once, one cycle before the first jet beat, and the RAM
  // output holds them for the six beats.
  assign jets_read = build_active_q && build_beat_q == BeatWidth'(FirstJetBeat - 1);
  assign jets_read_slot = build_slot_q;

  // Cluster beat k is read one cycle ahead of its push.
  assign frame_read = build_active_q && build_beat_q >= BeatWidth'(FirstClusterBeat - 1) &&
      build_beat_q < BeatWidth'(FirstJetBeat - 1);
  assign frame_read_addr = {
    build_bank_q, PairWidth'(build_beat_q - BeatWidth'(FirstClusterBeat - 1))
  };

  always_comb begin
    if (release_now) begin
      push      = release_accept;
      push_data = {1'b0, header};
    end else begin
      push      = build_active_q;
      push_data = {build_last, build_data};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_active_q  <= 1'b0;
      build_beat_q    <= '0;
      build_bank_q    <= 1'b0;
      build_present_q <= 1'b0;
      build_jets_q    <= 1'b0;
      build_slot_q    <= '0;
      build_sums_q    <= '0;
      dropped_since_q <= 1'b0;
    end else begin
      if (release_now) begin
        build_active_q  <= release_accept;
        build_beat_q    <= BeatWidth'(1);
        build_bank_q    <= release_bank;
        build_present_q <= release_present;
        build_jets_q    <= jets_present;
        build_slot_q    <= release_slot;
        build_sums_q    <= sums_present ? sums_q[release_slot] : '0;
        dropped_since_q <= !release_accept;
      end else if (build_active_q) begin
        build_beat_q <= build_beat_q + 1'b1;
        if (build_last) begin
          build_active_q <= 1'b0;
        end
      end
    end
  end

  // A bank is freed when its frame is dropped or skipped, or after the builder has read it. The
  // sequence number of a bank has no reset, so it is compared only once the bank is loaded.
  always_comb begin
    bank_clear = '0;
    if (release_now && bank_loaded_q[release_bank] &&
        bank_seq_q[release_bank] == release_entry.seq && !(release_accept && release_present)) begin
      bank_clear[release_bank] = 1'b1;
    end
    if (build_active_q && build_last) begin
      bank_clear[build_bank_q] = 1'b1;
    end
  end

  // OUTPUT FIFO
  logic [OutWidth:0] out_data;

  cct_sort_out_fifo #(
      .Depth(FifoDepth),
      .Width(OutWidth + 1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_data_i(push_data),
      .level_o    (fifo_level),
      .out_valid_o(out_tvalid_o),
      .out_ready_i(out_tready_i),
      .out_data_o (out_data)
  );

  // TLAST is masked by TVALID because the FIFO's output data register has no reset, and TLAST
  // would otherwise be unknown from reset until the first beat.
  assign out_tlast_o = out_tvalid_o && out_data[OutWidth];
  assign out_tdata_o = out_data[OutWidth-1:0];

  // FRAME REPORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_report_valid_o <= 1'b0;
      frame_report_o       <= '0;
    end else begin
      frame_report_valid_o <= release_now;
      if (release_now) begin
        frame_report_o <= '{
            flags: release_flags,
            resync: release_entry.resync,
            dropped: !release_accept,
            clusters: header.clusters,
            jets: header.jets
        };
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [$clog2(Cfg.slot_cycles + 1)-1:0] t0_gap_q;
  logic [                   NumSlots-1:0] slot_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t0_gap_q <= '1;
    end else if (t0_i) begin
      t0_gap_q <= 1;
    end else if (32'(t0_gap_q) < Cfg.slot_cycles) begin
      t0_gap_q <= t0_gap_q + 1'b1;
    end
  end

  always_comb begin
    slot_in_flight = '0;
    for (int unsigned entry = 0; entry < NumSlots; entry++) begin
      if (PendingWidth'(entry) < pending_count_q) begin
        slot_in_flight[pending_q[pending_head_q+SlotIndexWidth'(entry)].seq[SlotIndexWidth-1:0]] = 1'b1;
      end
    end
  end

  // Jets and sums of an event must arrive before T0+L-24, that is at least 24 cycles before the
  // cycle in which the release is decided.
  localparam int unsigned ArrivalMargin = 24;
  logic jets_in_time;
  logic sums_in_time;

  always_comb begin
    jets_in_time = 1'b0;
    sums_in_time = 1'b0;
    for (int unsigned entry = 0; entry < NumSlots; entry++) begin
      seq_t                  seq;
      logic [TimerWidth-1:0] ahead;
      seq   = pending_q[pending_head_q+SlotIndexWidth'(entry)].seq;
      ahead = pending_q[pending_head_q+SlotIndexWidth'(entry)].due - timer_q;
      if (PendingWidth'(entry) < pending_count_q && 32'(ahead) >= ArrivalMargin) begin
        jets_in_time = jets_in_time || seq == jets_tag_i.seq;
        sums_in_time = sums_in_time || seq == sums_tag_i.seq;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i |-> jets_in_time)
  else $error("jets of event %0d later than T0+L-%0d", jets_tag_i.seq, ArrivalMargin);

  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i |-> sums_in_time)
  else $error("sums of event %0d later than T0+L-%0d", sums_tag_i.seq, ArrivalMargin);

  initial
    assert (Cfg.latency > FrameBeats && Cfg.slot_cycles > FrameBeats)
    else $fatal(1, "latency and slot period must exceed one frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni) t0_i |-> 32'(t0_gap_q) >= Cfg.slot_cycles)
  else $error("T0 pulses closer than one slot period");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t0_i |-> pending_count_q < PendingWidth'(NumSlots) || release_now)
  else $error("more than %0d events in flight", NumSlots);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now |-> bank_loaded_q[release_bank] && bank_ready_q[release_bank])
  else $error("clusters of event %0d not sorted by its release", release_entry.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now |-> bank_seq_q[release_bank] == release_entry.seq)
  else
    $error(
        "cluster tag %0d does not match released event %0d",
        bank_seq_q[release_bank],
        release_entry.seq
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_now |-> jets_present && sums_present)
  else $error("jets or sums of event %0d missing at its release", release_entry.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i |-> !jets_loaded_q[jets_slot] && slot_in_flight[jets_slot])
  else $error("jets of event %0d arrived for an occupied or idle slot", jets_tag_i.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sums_valid_i |-> !sums_loaded_q[sums_slot] && slot_in_flight[sums_slot])
  else $error("sums of event %0d arrived for an occupied or idle slot", sums_tag_i.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i |-> 32'(jet_count_i) <= NumJets)
  else $error("jet count %0d", jet_count_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) clusters_valid_i |-> !hold_busy_q)
  else $error("clusters arrived while the previous event was still being sorted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clusters_valid_i |-> !bank_loaded_q[capture_bank])
  else $error("clusters of event %0d overwrite an unreleased bank", clusters_tag_i.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_now |-> !build_active_q)
  else $error("release while the previous frame is still being built");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid |-> !gather_active_q)
  else $error("sort finished during a gather");

  for (genvar source = 0; source < NumFlagSources; source++) begin : g_flag_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flag_valid_i[source] |-> slot_in_flight[flag_i[source].slot])
    else
      $error(
          "flag report from source %0d for slot %0d with no event in flight",
          source,
          flag_i[source].slot
      );
  end

  // Proof properties
  logic [  BeatWidth-1:0] push_beat_q;  // beats of the current frame pushed so far
  logic                   last_dropped_q;
  logic [Cfg.latency-2:0] t0_history_q;
  logic                   released_q;
  seq_t                   released_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_beat_q    <= '0;
      last_dropped_q <= 1'b0;
      t0_history_q   <= '0;
      released_q     <= 1'b0;
      released_seq_q <= '0;
    end else begin
      t0_history_q <= {t0_history_q[Cfg.latency-3:0], t0_i};
      if (release_now) begin
        released_q     <= 1'b1;
        released_seq_q <= release_entry.seq;
      end
      if (release_now) begin
        last_dropped_q <= !release_accept;
      end
      if (push) begin
        push_beat_q <= push_data[OutWidth] ? '0 : push_beat_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_now == t0_history_q[Cfg.latency-2])
  else $error("frame release not at T0 + L - 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now && released_q |-> release_entry.seq == released_seq_q + 1'b1)
  else $error("frame of event %0d released after event %0d", release_entry.seq, released_seq_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now |-> push == (32'(fifo_level) + FrameBeats <= FifoDepth) && push_beat_q == '0)
  else $error("release does not follow the output FIFO rule");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now && push |-> push_data[127:120] == FrameMarker && push_data[43] == last_dropped_q)
  else $error("released header without marker or dropped bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_beat_q != '0 |-> push && !release_now)
  else $error("frame cut after %0d beats", push_beat_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_data[OutWidth] == (push_beat_q == BeatWidth'(FrameBeats - 1)))
  else $error("frame end not on beat %0d", FrameBeats - 1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_now && push && fifo_level == '0 |=> out_tvalid_o && out_tdata_o[127:120] == FrameMarker)
  else $error("header not on the stream at T0 + L with the output FIFO empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_now |=> frame_report_valid_o)
  else $error("no counter update for a released frame");
`endif

endmodule
