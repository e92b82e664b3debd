`include "unit_check.svh"

module tb_sort_out;
  import cct_pkg::*;

  localparam cct_cfg_t Cfg = CfgLarge;
  localparam int FrameLatency = Cfg.latency;
  localparam int RandomEvents = 48;
  localparam int StallOffsets = FrameBeats;  // stalls from the release through beat 39
  localparam int LongestStall = 3;
  localparam int FirstSingle = RandomEvents;  // frames released into an empty FIFO
  localparam int FirstPair = FirstSingle + LongestStall * StallOffsets;  // frames queued in pairs
  localparam int PairOffsets = 2 * FrameBeats;
  localparam int NumEvents = FirstPair + 2 * PairOffsets;
  localparam int NumClusters = MaxSeeds;
  localparam int FifoBeats = 2 * FrameBeats;
  localparam int ResetCycles = 10;
  localparam int FirstT0 = 40;
  localparam int ArrivalEarliest = 585;
  localparam int ArrivalLatest = 606;
  localparam int FlagLatest = FrameLatency - 1;
  localparam int JetsEarliest = 150;
  localparam int JetsLatest = FrameLatency - 25;  // the specification's T0+L-24 bound
  localparam int FirstSeq = 65530;  // crosses the event number wrap
  localparam int unsigned Seed = 5;
  localparam int MissingEvent = 3;  // the event whose sums are withheld under +sums_missing

  typedef logic [OutWidth:0] beat_t;  // TLAST above the data

  typedef struct {
    beat_t beat;
    int    exact_cycle;  // -1 when only order and content are checked
    int    event_index;
    int    beat_index;
  } expected_t;

  typedef struct {
    int         event_index;
    cct_flags_t flags;
  } report_t;

  // DUT
  logic                                    clk;
  logic                                    rst_n;
  logic                                    t0;
  cct_tag_t                                t0_tag;
  logic                                    clusters_valid;
  cct_cluster_entry_t [   NumClusters-1:0] clusters;
  logic               [               6:0] cluster_count;
  logic               [  FullSumWidth-1:0] total_et;
  logic               [  FullSumWidth-1:0] unclustered_et;
  cct_tag_t                                clusters_tag;
  logic                                    jets_valid;
  cct_jet_entry_t     [       NumJets-1:0] jets;
  logic               [ JetCountWidth-1:0] jet_count;
  cct_tag_t                                jets_tag;
  logic                                    sums_valid;
  cct_sums_t                               sums_in;
  cct_tag_t                                sums_tag;
  logic               [NumFlagSources-1:0] flag_valid;
  cct_flag_report_t   [NumFlagSources-1:0] flag;
  logic               [      OutWidth-1:0] out_tdata;
  logic                                    out_tvalid;
  logic                                    out_tready;
  logic                                    out_tlast;
  logic                                    frame_report_valid;
  cct_frame_report_t                       frame_report;

  cct_sort_out #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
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
      .sums_i              (sums_in),
      .sums_tag_i          (sums_tag),
      .flag_valid_i        (flag_valid),
      .flag_i              (flag),
      .out_tdata_o         (out_tdata),
      .out_tvalid_o        (out_tvalid),
      .out_tready_i        (out_tready),
      .out_tlast_o         (out_tlast),
      .frame_report_valid_o(frame_report_valid),
      .frame_report_o      (frame_report)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCHEDULE
  int                                    t0_cycle         [NumEvents];
  int                                    arrival_cycle    [NumEvents];
  cct_tag_t                              event_tag        [NumEvents];
  cct_cluster_entry_t [ NumClusters-1:0] event_clusters   [NumEvents];
  int                                    event_count      [NumEvents];
  logic               [FullSumWidth-1:0] event_total      [NumEvents];
  logic               [FullSumWidth-1:0] event_unclustered[NumEvents];
  cct_flags_t                            event_flags      [NumEvents];
  cct_jet_entry_t     [     NumJets-1:0] event_jets       [NumEvents];
  int                                    event_jet_count  [NumEvents];
  cct_sums_t                             event_sums       [NumEvents];
  int                                    jets_at          [int];
  int                                    sums_at          [int];
  int                                    t0_at            [int];
  int                                    arrival_at       [int];
  int                                    release_at       [int];
  report_t                               report_at        [longint];
  bit                                    stall_at         [int];
  int                                    last_cycle;
  bit                                    sums_missing;
  int                                    tie_events;
  int                                    collision_cycles;
  int                                    directed_stalls;

  function automatic int release_cycle(int index);
    return t0_cycle[index] + FrameLatency;
  endfunction

  function automatic longint report_key(int cycle, int source);
    return longint'(cycle) * NumFlagSources + longint'(source);
  endfunction

  function automatic void add_report(int index, int source, int cycle, cct_flags_t flags);
    report_at[report_key(cycle, source)] = '{event_index: index, flags: flags};
    event_flags[index] = event_flags[index] | flags;
  endfunction

  function automatic cct_tag_t random_tag();
    cct_tag_t tag;
    tag.seq      = seq_t'($urandom());
    tag.bcid     = bcid_t'($urandom());
    tag.resync   = 1'($urandom());
    tag.bank     = 1'($urandom());
    tag.settings = $bits(cct_settings_t)'({$urandom(), $urandom(), $urandom()});
    return tag;
  endfunction

  function automatic cct_flags_t random_flags();
    cct_flags_t flags;
    flags = '0;
    case ($urandom_range(
        0, 4
    ))
      0: flags.lane_fail = lane_mask_t'($urandom());
      1: flags.seed_overflow = 1'b1;
      2: flags.unconverged = 1'b1;
      3: flags.far_drop = 1'b1;
      default: flags.sat = 1'b1;
    endcase
    return flags;
  endfunction

  function automatic void make_clusters(int index);
    int                                    mode;
    int                                    valid_count;
    int                                    label;
    logic               [FullSumWidth-1:0] full_et;
    cct_cluster_entry_t                    entry;

    // Invalid entries carry junk, which must not reach the frame.
    for (int slot = 0; slot < NumClusters; slot++) begin
      entry                       = '0;
      entry.full_et               = FullSumWidth'($urandom());
      entry.obj                   = {$urandom(), $urandom()};
      entry.obj.valid             = 1'b0;
      event_clusters[index][slot] = entry;
    end

    mode = $urandom_range(0, 9);
    if (event_tag[index].resync || mode == 0) begin
      valid_count = 0;
    end else if (mode <= 2) begin
      valid_count = NumClusters;
    end else begin
      valid_count = $urandom_range(1, NumClusters - 1);
    end
    if (valid_count > 1 && mode % 3 == 1) begin
      tie_events++;
    end

    for (int placed = 0; placed < valid_count; placed++) begin
      do begin
        label = $urandom_range(0, NumClusters - 1);
      end while (event_clusters[index][label].obj.valid);
      case (mode % 3)
        0: full_et = FullSumWidth'($urandom_range(0, (1 << FullSumWidth) - 1));
        1: full_et = FullSumWidth'(100 * $urandom_range(0, 4));
        default: full_et = FullSumWidth'($urandom_range(0, 70000));
      endcase
      entry                        = '0;
      entry.full_et                = full_et;
      entry.obj                    = {$urandom(), $urandom()};
      entry.obj.valid              = 1'b1;
      entry.obj.et                 = (full_et > 65535) ? 16'hFFFF : full_et[15:0];
      event_clusters[index][label] = entry;
    end

    event_count[index]       = valid_count;
    event_total[index]       = FullSumWidth'($urandom());
    event_unclustered[index] = FullSumWidth'($urandom());
    if (event_tag[index].resync) begin
      event_total[index]       = '0;
      event_unclustered[index] = '0;
    end
  endfunction

  // Entries past the count carry junk with the valid bit low, and valid ones junk in the reserved
  // bits. Neither may reach the frame.
  function automatic void make_jets(int index);
    int count;
    cct_jet_entry_t entry;

    count = $urandom_range(0, NumJets);
    if (index % 6 == 1) count = NumJets;
    if (event_tag[index].resync) count = 0;
    for (int slot = 0; slot < NumJets; slot++) begin
      entry                   = '0;
      entry.full_et           = JetSumWidth'($urandom());
      entry.obj               = {$urandom(), $urandom()};
      entry.obj.valid         = slot < count;
      event_jets[index][slot] = entry;
    end
    event_jet_count[index] = count;
    event_sums[index] = event_tag[index].resync ? '0 : cct_sums_t'({$urandom(), $urandom()});
  endfunction

  function automatic int free_cycle(ref int at[int], input int cycle);
    while (at.exists(
        cycle
    )) begin
      cycle--;
    end
    return cycle;
  endfunction

  function automatic void stall(int first, int last);
    for (int cycle = first; cycle <= last; cycle++) begin
      stall_at[cycle] = 1'b1;
    end
  endfunction

  task automatic build_schedule();
    int gap;
    int cycle;
    int same_cycle;

    // Events 20 to 28, and the second event of each queued pair, are exactly one slot apart.
    for (int index = 0; index < NumEvents; index++) begin
      if (index == 0) begin
        t0_cycle[index] = FirstT0;
      end else begin
        gap = Cfg.slot_cycles;
        if (!(index >= 20 && index <= 28) && !(index >= FirstPair && (index - FirstPair) % 2 == 1) &&
            $urandom_range(
                0, 9
            ) >= 7) begin
          gap += $urandom_range(1, 110);
        end
        t0_cycle[index] = t0_cycle[index-1] + gap;
      end
      event_tag[index]        = random_tag();
      event_tag[index].seq    = seq_t'(FirstSeq + index);
      event_tag[index].resync = (index % 11 == 7);
      event_flags[index]      = '0;
      make_clusters(index);
      make_jets(index);

      arrival_cycle[index] = t0_cycle[index] + $urandom_range(ArrivalEarliest, ArrivalLatest);
      if (index % 4 == 3) begin
        arrival_cycle[index] = t0_cycle[index] + ArrivalLatest;
      end

      // Every fifth event's jets and sums come at the latest cycle the specification allows.
      gap = (index % 5 == 0) ? JetsLatest : $urandom_range(JetsEarliest, JetsLatest);
      jets_at[free_cycle(jets_at, t0_cycle[index]+gap)] = index;
      gap = (index % 5 == 0) ? JetsLatest : $urandom_range(JetsEarliest, JetsLatest);
      sums_at[free_cycle(sums_at, t0_cycle[index]+gap)] = index;

      t0_at[t0_cycle[index]] = index;
      arrival_at[arrival_cycle[index]] = index;
      release_at[release_cycle(index)] = index;
    end

    // Flag reports at random cycles, never two from one source in a cycle
    for (int index = 0; index < NumEvents; index++) begin
      for (int source = 0; source < NumFlagSources; source++) begin
        if ($urandom_range(0, 1) == 1) begin
          cycle = t0_cycle[index] + $urandom_range(1, ArrivalLatest);
          while (report_at.exists(
              report_key(cycle, source)
          )) begin
            cycle++;
          end
          if (cycle <= t0_cycle[index] + FlagLatest) begin
            add_report(index, source, cycle, random_flags());
          end
        end
      end

      // Every source in one cycle, and a report in the last cycle before release
      if (index % 5 == 2) begin
        same_cycle = t0_cycle[index] + 300;
        while (1) begin
          int busy = 0;
          for (int source = 0; source < NumFlagSources; source++) begin
            busy += int'(report_at.exists(report_key(same_cycle, source)));
          end
          if (busy == 0) break;
          same_cycle++;
        end
        for (int source = 0; source < NumFlagSources; source++) begin
          add_report(index, source, same_cycle, random_flags());
        end
        collision_cycles++;
      end
      if (index % 7 == 6 && !report_at.exists(
              report_key(t0_cycle[index] + FlagLatest, NumFlagSources - 1)
          )) begin
        add_report(index, NumFlagSources - 1, t0_cycle[index] + FlagLatest, random_flags());
      end
    end

    // Short stalls during events 10 to 17
    for (int index = 10; index <= 17; index++) begin
      for (int burst = 0; burst < 3; burst++) begin
        cycle = release_cycle(index) + $urandom_range(0, 80);
        stall(cycle, cycle + $urandom_range(0, 11));
      end
    end

    // One beat of frame 20 left behind frame 21 leaves 39 beats free when frame 22 is released
    stall(release_cycle(20) + FrameBeats - 1, release_cycle(22) + 5);

    // Frame 25 finds exactly 40 beats free, frames 26 and 27 find none
    stall(release_cycle(24) - 5, release_cycle(27) + 10);

    // As for frame 22, but the stall ends before frame 31 is released, so the beat of frame 29
    // leaves in the release cycle. The frame is still dropped.
    stall(release_cycle(29) + FrameBeats - 1, release_cycle(31) - 1);

    // Random readiness from event 32 to event 39
    for (cycle = release_cycle(32) - 50; cycle <= release_cycle(39) + 40; cycle++) begin
      if ($urandom_range(0, 9) >= 6) begin
        stall_at[cycle] = 1'b1;
      end
    end

    // Stalls of one, two and three cycles at each offset from the release through beat 39, each
    // frame released into an empty FIFO
    for (int length = 1; length <= LongestStall; length++) begin
      for (int offset = 0; offset < StallOffsets; offset++) begin
        cycle = release_cycle(FirstSingle + (length - 1) * StallOffsets + offset) + offset;
        stall(cycle, cycle + length - 1);
        directed_stalls++;
      end
    end

    // Two frames held one slot apart, the stream resumed one cycle before, at or one cycle after
    // the second release, then a one-cycle stall at each beat of the pair
    for (int offset = 0; offset < PairOffsets; offset++) begin
      int first;
      int resume;
      first  = FirstPair + 2 * offset;
      resume = release_cycle(first + 1) + offset % 3 - 1;
      stall(release_cycle(first) - 1, resume - 1);
      stall(resume + offset, resume + offset);
      directed_stalls++;
    end

    last_cycle = release_cycle(NumEvents - 1) + 4 * FifoBeats;

    // Under +sums_missing the sums of one event never come, and the run ends at its release.
    if (sums_missing) begin
      foreach (sums_at[cycle]) begin
        if (sums_at[cycle] == MissingEvent) sums_at.delete(cycle);
      end
      last_cycle = release_cycle(MissingEvent) + 1;
    end
  endtask

  // REFERENCE MODEL
  // Written from the output frame description, independent of the network in the design.
  beat_t             model_beats     [FrameBeats];
  expected_t         expected_q      [         $];
  int                pushed_beats;
  int                accepted_beats;
  bit                dropped_since;
  int                frames_accepted;
  int                frames_dropped;
  int                frames_exact;
  int                edge_drops;
  int                reports_seen;
  bit                report_due;
  cct_frame_report_t report_expected;

  function automatic void model_frame(int index, bit dropped);
    logic         [OutWidth-1:0] header;
    logic         [OutWidth-1:0] sums;
    cct_cluster_t                ranked [NumClusters];
    bit                          taken  [NumClusters];
    int                          best;
    cct_flags_t                  flags;

    flags           = event_flags[index];
    header          = '0;
    header[11:0]    = event_tag[index].bcid;
    header[27:12]   = event_tag[index].seq;
    header[37:28]   = flags.lane_fail;
    header[38]      = flags.seed_overflow;
    header[39]      = flags.unconverged;
    header[40]      = flags.far_drop;
    header[41]      = flags.sat;
    header[42]      = event_tag[index].resync;
    header[43]      = dropped;
    header[50:44]   = 7'(event_count[index]);
    header[54:51]   = 4'(event_jet_count[index]);
    header[127:120] = 8'hC7;

    sums            = '0;
    sums[24:0]      = event_total[index];
    sums[49:25]     = event_unclustered[index];
    sums[65:50]     = event_sums[index].ht;
    sums[81:66]     = event_sums[index].met;
    sums[91:82]     = event_sums[index].met_angle;

    // Selection by largest full ET, lowest own label first among equals
    for (int slot = 0; slot < NumClusters; slot++) begin
      taken[slot] = 1'b0;
    end
    for (int rank = 0; rank < NumClusters; rank++) begin
      best = -1;
      for (int slot = 0; slot < NumClusters; slot++) begin
        if (!taken[slot] && event_clusters[index][slot].obj.valid) begin
          if (best < 0 || event_clusters[index][slot].full_et > event_clusters[index][best].full_et) begin
            best = slot;
          end
        end
      end
      if (best < 0) begin
        ranked[rank] = '0;
      end else begin
        taken[best]           = 1'b1;
        ranked[rank]          = event_clusters[index][best].obj;
        ranked[rank].reserved = '0;
      end
    end

    for (int beat = 2 + ClusterBeats; beat < FrameBeats; beat++) begin
      model_beats[beat] = '0;
    end
    model_beats[0] = {1'b0, header};
    model_beats[1] = {1'b0, sums};
    for (int pair = 0; pair < ClusterBeats; pair++) begin
      model_beats[2+pair] = {1'b0, ranked[2*pair+1], ranked[2*pair]};
    end
    for (int slot = 0; slot < NumJets; slot++) begin
      cct_jet_t jet;
      jet = '0;
      if (slot < event_jet_count[index]) begin
        jet          = event_jets[index][slot].obj;
        jet.reserved = '0;
      end
      model_beats[2+ClusterBeats+slot/2][64*(slot%2)+:64] = jet;
    end
    model_beats[FrameBeats-1][OutWidth] = 1'b1;
  endfunction

  // The FIFO holds every beat of an accepted frame that has not been handed over before this cycle.
  function automatic void model_release(int cycle);
    int index;
    int held;
    int taken;
    bit accept;
    bit exact;

    index  = release_at[cycle];
    held   = pushed_beats - accepted_beats;
    accept = FifoBeats - held >= FrameBeats;
    model_frame(index, dropped_since);
    exact = accept && held == 0;
    // 39 beats free while one leaves
    if (held == FifoBeats - FrameBeats + 1 && !stall_at.exists(cycle)) begin
      edge_drops++;
    end

    // From an empty FIFO beat k is taken in the k-th cycle with TREADY high from the release.
    if (accept) begin
      taken = cycle;
      for (int beat = 0; beat < FrameBeats; beat++) begin
        while (stall_at.exists(
            taken
        )) begin
          taken++;
        end
        expected_q.push_back('{beat: model_beats[beat], exact_cycle: exact ? taken : -1,
                             event_index: index, beat_index: beat});
        taken++;
      end
      pushed_beats += FrameBeats;
      frames_accepted++;
      frames_exact += int'(exact);
      dropped_since = 1'b0;
    end else begin
      frames_dropped++;
      dropped_since = 1'b1;
    end

    report_due = 1'b1;
    report_expected = '{
        flags: event_flags[index],
        resync: event_tag[index].resync,
        dropped: !accept,
        clusters: 7'(event_count[index]),
        jets: 4'(event_jet_count[index])
    };
  endfunction

  // CHECKS
  int cycle_count;
  bit frame_open;  // a beat offered and the beat with TLAST not yet taken
  bit ready_before;
  int stall_ends;  // cycles with TREADY high after a stall inside a frame

  task automatic fail(string message);
    `UNIT_FAIL($sformatf("cycle %0d: %s", cycle_count, message));
  endtask

  task automatic check_cycle(int cycle);
    expected_t expected;

    report_due = 1'b0;
    if (release_at.exists(cycle)) begin
      model_release(cycle);
    end

    if (frame_report_valid !== report_due) begin
      fail($sformatf("frame report valid is %b, expected %b", frame_report_valid, report_due));
    end
    if (report_due) begin
      reports_seen++;
      if (frame_report !== report_expected) begin
        fail($sformatf("frame report %h, expected %h", frame_report, report_expected));
      end
    end

    // No bubble inside a frame while the stream is ready
    if (frame_open && out_tready === 1'b1) begin
      if (out_tvalid !== 1'b1) begin
        fail($sformatf(
             "TVALID low with TREADY high inside the frame of event %0d before beat %0d",
             expected_q[0].event_index,
             expected_q[0].beat_index
             ));
      end
      stall_ends += int'(!ready_before);
    end
    ready_before = out_tready === 1'b1;

    if (out_tvalid === 1'b1 && out_tready === 1'b1) begin
      if (expected_q.size() == 0) begin
        fail("beat with no frame expected");
      end
      expected = expected_q.pop_front();
      if ({out_tlast, out_tdata} !== expected.beat) begin
        fail($sformatf(
             "event %0d beat %0d is %h, expected %h",
             expected.event_index,
             expected.beat_index,
             {
               out_tlast, out_tdata
             },
             expected.beat
             ));
      end
      if (expected.exact_cycle >= 0 && expected.exact_cycle != cycle) begin
        fail($sformatf(
             "event %0d beat %0d accepted at %0d, expected at %0d",
             expected.event_index,
             expected.beat_index,
             cycle,
             expected.exact_cycle
             ));
      end
      accepted_beats++;
      frame_open = !expected.beat[OutWidth];
    end else if (expected_q.size() != 0 && expected_q[0].exact_cycle == cycle) begin
      fail($sformatf(
           "event %0d beat %0d missing at its exact cycle",
           expected_q[0].event_index,
           expected_q[0].beat_index
           ));
    end

    if (out_tvalid !== 1'b0 && out_tvalid !== 1'b1) begin
      fail("TVALID unknown");
    end
    if (out_tvalid === 1'b1 && !(out_tready === 1'b1 && out_tlast === 1'b1)) begin
      frame_open = 1'b1;
    end
    if (out_tvalid === 1'b0 && out_tlast !== 1'b0) begin
      fail($sformatf("TLAST is %b while TVALID is low", out_tlast));
    end
  endtask

  // STIMULUS
  task automatic drive(int cycle);
    cct_flag_report_t [NumFlagSources-1:0] reports;
    logic             [NumFlagSources-1:0] valid;
    report_t                               report;
    int                                    index;

    rst_n      <= cycle >= ResetCycles;
    out_tready <= !stall_at.exists(cycle);

    t0         <= t0_at.exists(cycle);
    t0_tag     <= random_tag();
    if (t0_at.exists(cycle)) begin
      t0_tag <= event_tag[t0_at[cycle]];
    end

    clusters_valid <= arrival_at.exists(cycle);
    if (arrival_at.exists(cycle)) begin
      index = arrival_at[cycle];
      clusters       <= event_clusters[index];
      cluster_count  <= 7'(event_count[index]);
      total_et       <= event_total[index];
      unclustered_et <= event_unclustered[index];
      clusters_tag   <= event_tag[index];
    end else begin
      clusters       <= 'x;
      cluster_count  <= 'x;
      total_et       <= 'x;
      unclustered_et <= 'x;
      clusters_tag   <= 'x;
    end

    jets_valid <= jets_at.exists(cycle);
    sums_valid <= sums_at.exists(cycle);
    jets       <= 'x;
    jet_count  <= 'x;
    jets_tag   <= 'x;
    sums_in    <= 'x;
    sums_tag   <= 'x;
    if (jets_at.exists(cycle)) begin
      index = jets_at[cycle];
      jets      <= event_jets[index];
      jet_count <= 4'(event_jet_count[index]);
      jets_tag  <= event_tag[index];
    end
    if (sums_at.exists(cycle)) begin
      index = sums_at[cycle];
      sums_in  <= event_sums[index];
      sums_tag <= event_tag[index];
    end

    valid   = '0;
    reports = 'x;
    for (int source = 0; source < NumFlagSources; source++) begin
      if (report_at.exists(report_key(cycle, source))) begin
        report                = report_at[report_key(cycle, source)];
        valid[source]         = 1'b1;
        reports[source].slot  = event_tag[report.event_index].seq[SlotIndexWidth-1:0];
        reports[source].flags = report.flags;
      end
    end
    flag_valid <= valid;
    flag       <= reports;
  endtask

  // SUMS MISSING
  // The specification stops the simulation with an assertion when sums come later than T0+L-24.
  // Sums that never come must therefore stop it between that bound and the release, before any
  // beat of the frame leaves. The make target checks the assertion's message in the log.
  task automatic check_sums_missing(int cycle);
    if (cycle == t0_cycle[MissingEvent] + JetsLatest + 1) begin
      $display("sums of event %0d withheld past T0+L-24 at cycle %0d", event_tag[MissingEvent].seq,
               cycle);
    end
    if (cycle == release_cycle(MissingEvent)) begin
      fail($sformatf(
           "frame of event %0d reached T0+L without its sums and the simulation did not stop",
           event_tag[MissingEvent].seq
           ));
    end
  endtask

  // MAIN
  // One process drives every input, so each cycle is checked before the next one is driven.
  initial begin
    sums_missing = $test$plusargs("sums_missing");
    void'($urandom(Seed));
    tie_events       = 0;
    collision_cycles = 0;
    pushed_beats     = 0;
    accepted_beats   = 0;
    dropped_since    = 1'b0;
    frames_accepted  = 0;
    frames_dropped   = 0;
    frames_exact     = 0;
    edge_drops       = 0;
    reports_seen     = 0;
    directed_stalls  = 0;
    frame_open       = 1'b0;
    ready_before     = 1'b0;
    stall_ends       = 0;
    build_schedule();
    drive(0);

    for (cycle_count = 0; cycle_count < last_cycle; cycle_count++) begin
      @(posedge clk);
      if (sums_missing) begin
        check_sums_missing(cycle_count);
      end
      if (cycle_count >= ResetCycles) begin
        check_cycle(cycle_count);
      end
      drive(cycle_count + 1);
    end

    if (expected_q.size() != 0) begin
      fail($sformatf("%0d beats never arrived", expected_q.size()));
    end
    if (reports_seen != NumEvents) begin
      fail($sformatf("%0d frame reports for %0d events", reports_seen, NumEvents));
    end
    if (frames_dropped < 3 || frames_exact < 15 || tie_events == 0 || collision_cycles == 0 ||
        edge_drops == 0 || stall_ends < directed_stalls) begin
      fail($sformatf(
           "scenario too weak: %0d dropped, %0d exact, %0d tie events, %0d edge drops, %0d of %0d stall ends inside a frame",
           frames_dropped,
           frames_exact,
           tie_events,
           edge_drops,
           stall_ends,
           directed_stalls
           ));
    end
    $display(
        "frames accepted %0d, dropped %0d, exact timing %0d, events with ties %0d, edge drops %0d, stall ends inside a frame %0d",
        frames_accepted, frames_dropped, frames_exact, tie_events, edge_drops, stall_ends);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * 200000);
    `UNIT_FAIL($sformatf("watchdog expired at cycle %0d", cycle_count));
  end

endmodule
