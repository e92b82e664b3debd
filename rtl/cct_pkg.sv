// Shared configuration, types and schedule of the clustering trigger.
package cct_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_phi;      // rows per event
    int unsigned num_eta;      // towers per row
    int unsigned num_lanes;    // input links
    int unsigned slot_cycles;  // cycles between events
    int unsigned skew_max;     // header lateness accepted
    int unsigned max_seeds;    // labelled seeds per event
    int unsigned queue_depth;  // queue FIFO entries
    int unsigned pop_budget;   // queue pops per event
    int unsigned latency;      // first row to first output beat
  } cct_cfg_t;

  localparam int unsigned TowersPerLane = 4;
  localparam int unsigned NumPhi = 72;
  localparam int unsigned SlotCycles = 90;
  localparam int unsigned SkewMax = 16;
  localparam int unsigned MaxSeeds = 64;
  localparam int unsigned QueueDepth = 256;
  localparam int unsigned PopBudget = 80;
  localparam int unsigned Latency = 630;
  localparam int unsigned LatencyLimit = 640;

  localparam cct_cfg_t CfgLarge = '{
      num_phi: NumPhi,
      num_eta: 40,
      num_lanes: 10,
      slot_cycles: SlotCycles,
      skew_max: SkewMax,
      max_seeds: MaxSeeds,
      queue_depth: QueueDepth,
      pop_budget: PopBudget,
      latency: Latency
  };

  localparam cct_cfg_t CfgSmall = '{
      num_phi: NumPhi,
      num_eta: 16,
      num_lanes: 4,
      slot_cycles: SlotCycles,
      skew_max: SkewMax,
      max_seeds: MaxSeeds,
      queue_depth: QueueDepth,
      pop_budget: PopBudget,
      latency: Latency
  };

  // WIDTHS
  localparam int unsigned MaxLanes = 10;
  localparam int unsigned MaxEta = 40;
  localparam int unsigned LaneWidth = 64;
  localparam int unsigned EtWidth = 13;
  localparam int unsigned EtMax = (1 << EtWidth) - 1;
  localparam int unsigned BcidWidth = 12;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned PhiWidth = 7;
  localparam int unsigned EtaWidth = 6;
  localparam int unsigned LabelWidth = 6;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned OffsetWidth = 16;
  localparam int unsigned NumSegments = 16;
  localparam int unsigned SegmentShift = 9;  // ET bits below the segment index
  localparam int unsigned GainFracBits = 8;
  localparam int unsigned SlotIndexWidth = 3;  // events in flight, by sequence number
  localparam int unsigned ClusterCountWidth = $clog2(MaxSeeds + 1);
  localparam int unsigned TableAddrWidth = 12;  // word address of the table window
  localparam int unsigned PhaseWidth = $clog2(SlotCycles);
  localparam int unsigned LaneSkewWidth = $clog2(SkewMax + 1);

  typedef logic [BcidWidth-1:0] bcid_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [PhiWidth-1:0] phi_t;
  typedef logic [EtaWidth-1:0] eta_t;
  typedef logic [EtWidth-1:0] et_t;
  typedef logic [LabelWidth-1:0] label_id_t;
  typedef logic [MaxLanes-1:0] lane_mask_t;

  // TOWERS AND LABELS
  typedef struct packed {
    logic [1:0] quality;
    logic       sat;
    et_t        et;
  } cct_raw_tower_t;  // lane word, 16 bits

  typedef struct packed {
    logic sat;
    et_t  et;
  } cct_tower_t;  // calibrated or subtracted tower, 14 bits

  typedef struct packed {
    logic      mask;   // tower above the neighbour threshold
    logic      valid;  // tower carries a label
    label_id_t id;
  } cct_label_t;

  typedef struct packed {
    logic      valid;
    label_id_t id;
  } cct_own_label_t;  // seed number of a labelled seed tower

  // REGISTER SETTINGS
  typedef struct packed {
    et_t         seed_thr;
    et_t         nbr_thr;
    et_t         pu_cut;
    logic [15:0] jet_thr;
    logic [15:0] ht_thr;
    bcid_t       bcid_step;
    bcid_t       orbit_len;
  } cct_settings_t;

  localparam cct_settings_t SettingsReset = '{
      seed_thr: 13'd40,
      nbr_thr: 13'd8,
      pu_cut: 13'd16,
      jet_thr: 16'd200,
      ht_thr: 16'd120,
      bcid_step: 12'd9,
      orbit_len: 12'd3564
  };

  // EVENT TAG
  typedef struct packed {
    seq_t          seq;       // event number since reset
    bcid_t         bcid;      // predicted crossing ID
    logic          resync;    // empty frame of a resync gap
    logic          bank;      // calibration bank of this event
    cct_settings_t settings;
  } cct_tag_t;

  // Flags raised after the tag
  typedef struct packed {
    lane_mask_t lane_fail;
    logic       seed_overflow;
    logic       unconverged;
    logic       far_drop;
    logic       sat;
  } cct_flags_t;

  typedef struct packed {
    logic [SlotIndexWidth-1:0] slot;   // event number modulo 8
    cct_flags_t                flags;
  } cct_flag_report_t;

  // OUTPUT OBJECTS
  localparam int unsigned ObjEtWidth = 16;
  localparam int unsigned CentroidFrac = 4;  // 1/16 tower
  localparam int unsigned CentroidWeightFrac = 15;  // share weights in 1/32768 count
  localparam int unsigned CentroidWeightWidth = EtWidth + CentroidWeightFrac;
  localparam int unsigned EtaCentroidWidth = 10;
  localparam int unsigned PhiCentroidWidth = 11;
  localparam int unsigned ShapeWidth = 8;
  localparam int unsigned IsoWidth = 14;
  localparam int unsigned FullSumWidth = 25;  // 72 x 40 towers of 13 bits

  typedef struct packed {
    logic                        valid;
    logic                        sat;
    logic [2:0]                  reserved;
    logic [IsoWidth-1:0]         iso;
    logic [ShapeWidth-1:0]       shape;
    logic [PhiCentroidWidth-1:0] phi16;
    logic [EtaCentroidWidth-1:0] eta16;
    logic [ObjEtWidth-1:0]       et;
  } cct_cluster_t;  // 64 bits

  typedef struct packed {
    logic                  valid;
    logic                  sat;
    logic [32:0]           reserved;
    phi_t                  phi;
    eta_t                  eta;
    logic [ObjEtWidth-1:0] et;
  } cct_jet_t;  // 64 bits

  typedef struct packed {
    logic [FullSumWidth-1:0] full_et;  // E before the 16-bit clamp, for sorting and the sums
    cct_cluster_t            obj;
  } cct_cluster_entry_t;

  // JETS AND SUMS
  localparam int unsigned JetHalf = 4;  // window reaches four towers each way
  localparam int unsigned JetSumWidth = 20;  // 81 towers of 13 bits
  localparam int unsigned JetCrossWidth = 18;  // 17 towers of 13 bits
  localparam int unsigned JetCountWidth = 4;
  localparam int unsigned HtWidth = 16;
  localparam int unsigned MetWidth = 16;
  localparam int unsigned MetAngleWidth = 10;  // 1024 steps per turn
  localparam int unsigned TrigFracBits = 22;  // cosine and sine table scale

  localparam int unsigned JetKeyRows = 4;  // centre rows 0 to 3 carry the row bit

  // Peak key, one number
  typedef struct packed {
    logic [JetSumWidth-1:0]   sum;
    et_t                      centre;
    logic [JetCrossWidth-1:0] cross_sum;  // centre row and column, centre once
    logic                     row_bit;
  } cct_jet_key_t;

  typedef struct packed {
    logic [JetSumWidth-1:0] full_et;  // J before the 16-bit clamp, for ranking and HT
    cct_jet_t               obj;
  } cct_jet_entry_t;

  typedef struct packed {
    logic [MetAngleWidth-1:0] met_angle;
    logic [MetWidth-1:0]      met;
    logic [HtWidth-1:0]       ht;
  } cct_sums_t;

  typedef struct packed {
    cct_flags_t                   flags;
    logic                         resync;
    logic                         dropped;   // this frame found no room and was dropped
    logic [ClusterCountWidth-1:0] clusters;
    logic [JetCountWidth-1:0]     jets;
  } cct_frame_report_t;

  localparam int unsigned NumFlagSources = 5;  // ingest, pile-up, seed, queue, properties

  localparam int unsigned FrameBeats = 40;
  localparam int unsigned ClusterBeats = 32;
  localparam int unsigned JetBeats = 6;
  localparam int unsigned NumJets = 12;
  localparam int unsigned OutWidth = 128;
  localparam int unsigned SpyWidth = 64;
  localparam logic [7:0] FrameMarker = 8'hC7;

  // QUEUE ADDRESSES
  // Rows of the queue frame are kept as phi / 3 and phi mod 3, the bank of the row.
  localparam int unsigned QueuePhi3Width = $clog2(NumPhi / 3);

  typedef struct packed {
    logic [QueuePhi3Width-1:0] phi3;
    logic [1:0]                phim;
  } cct_queue_row_t;

  function automatic cct_queue_row_t queue_row(int unsigned phi);
    cct_queue_row_t row;
    row.phi3 = QueuePhi3Width'(phi / 3);
    row.phim = 2'(phi % 3);
    return row;
  endfunction

  function automatic cct_queue_row_t queue_row_next(cct_queue_row_t row);
    cct_queue_row_t next;
    next = row;
    if (row.phim == 2'd2) begin
      next.phim = 2'd0;
      next.phi3 = (row.phi3 == QueuePhi3Width'(NumPhi / 3 - 1)) ? '0 : row.phi3 + 1'b1;
    end else begin
      next.phim = row.phim + 2'd1;
    end
    return next;
  endfunction

  function automatic cct_queue_row_t queue_row_prev(cct_queue_row_t row);
    cct_queue_row_t prev;
    prev = row;
    if (row.phim == 2'd0) begin
      prev.phim = 2'd2;
      prev.phi3 = (row.phi3 == '0) ? QueuePhi3Width'(NumPhi / 3 - 1) : row.phi3 - 1'b1;
    end else begin
      prev.phim = row.phim - 2'd1;
    end
    return prev;
  endfunction

  // SCHEDULE
  localparam int unsigned IngestRowOut = SkewMax + 1;
  localparam int unsigned CalibLatency = 3;
  localparam int unsigned QueueDeadline = 180;  // queue window from the first pass-4 row
  localparam int unsigned ReadoutRows = NumPhi + 8;
  localparam int unsigned ReplayRows = NumPhi + 16;
  localparam int unsigned RowIndexWidth = $clog2(ReplayRows);  // replay and readout rows

  // Sweep break rows
  function automatic int unsigned sweep_break(int unsigned pass);
    case (pass)
      1: return 30;
      2: return 66;
      3: return 30;
      default: return 0;
    endcase
  endfunction

  localparam int unsigned BreakRow4 = sweep_break(3);  // first row of pass 4, taken by the queue

  // ELABORATION CHECKS
  function automatic bit cfg_ok(cct_cfg_t cfg);
    return cfg.num_phi == NumPhi && cfg.num_eta == cfg.num_lanes * TowersPerLane &&
        cfg.num_lanes <= MaxLanes && cfg.num_eta <= MaxEta && cfg.latency <= LatencyLimit &&
        cfg.slot_cycles >= ReplayRows && cfg.max_seeds == (1 << LabelWidth);
  endfunction

  // CRC-32, IEEE 802.3
  localparam logic [31:0] CrcPoly = 32'hEDB88320;
  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;

  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [LaneWidth-1:0] data);
    logic [31:0] next;
    next = crc;
    for (int i = 0; i < LaneWidth; i++) begin
      next = (next[0] ^ data[i]) ? ((next >> 1) ^ CrcPoly) : (next >> 1);
    end
    return next;
  endfunction

endpackage
