// Cluster energy, centroids, shape and isolation for four own labels per cycle.
module cct_props_final
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned NumLanes = 4,
    parameter int unsigned NumLabels = MaxSeeds,  // fewer only for a layout at reduced size
    parameter int unsigned Budget = 166,
    parameter int unsigned FinishLatency = 35,  // start to clusters valid, checked in every run
    parameter type entry_t = struct packed {
      phi_t                           phi;
      eta_t                           eta;
      cct_label_t                     label;
      logic [EtWidth+4:0]             share_sum;
      logic [CentroidWeightWidth+4:0] weight_sum;
      logic [CentroidWeightWidth+6:0] eta_moment;
      logic [CentroidWeightWidth+6:0] phi_moment;
      logic                           share_sat;
      logic [EtWidth+3:0]             core_et;
      logic [IsoWidth-1:0]            iso;
    },
    parameter type pool_t = struct packed {
      logic [FullSumWidth-1:0]          et;
      logic [FullSumWidth+EtaWidth-1:0] eta_moment;
      logic [FullSumWidth+PhiWidth-1:0] phi_moment;
      logic                             sat;
    },
    parameter type lead_t = struct packed {
      logic      valid;
      label_id_t id;
      et_t       et;
    },
    parameter type sums_t = struct packed {
      logic [FullSumWidth-1:0] total;
      logic [FullSumWidth-1:0] unclustered;
      logic                    far_drop;
    },
    localparam int unsigned StoreAddrWidth = $clog2(2 * NumLabels / NumLanes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic event_valid_i,
    input logic event_parity_i,
    input logic seeds_done_i,
    input logic seeds_parity_i,
    input logic pools_done_i,
    input logic pools_parity_i,

    output logic                                         read_en_o,
    output logic     [StoreAddrWidth-1:0]                read_addr_o,
    input  entry_t   [      NumLanes-1:0]                read_data_i,
    input  logic     [               1:0][NumLabels-1:0] present_i,
    input  lead_t    [               1:0][NumLabels-1:0] leads_i,
    input  pool_t    [               1:0][NumLabels-1:0] pools_i,
    input  phi_t     [               1:0][NumLabels-1:0] seed_phi_i,
    input  sums_t    [               1:0]                sums_i,
    input  cct_tag_t [               1:0]                tags_i,

    output logic                                       clusters_valid_o,
    output cct_cluster_entry_t [        NumLabels-1:0] clusters_o,
    output logic               [ClusterCountWidth-1:0] cluster_count_o,
    output logic               [     FullSumWidth-1:0] total_et_o,
    output logic               [     FullSumWidth-1:0] unclustered_et_o,
    output cct_tag_t                                   clusters_tag_o,
    output logic                                       flag_valid_o,
    output cct_flag_report_t                           flag_o
);

  localparam int unsigned HalfPhi = NumPhi / 2;
  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned NumSteps = NumLabels / NumLanes;
  localparam int unsigned IndexWidth = $clog2(NumLabels);
  localparam int unsigned LaneIndexWidth = $clog2(NumLanes);
  localparam int unsigned StepWidth = $clog2(NumSteps);
  localparam int unsigned CentroidScale = 1 << CentroidFrac;
  localparam int unsigned PhiRange = NumPhi * CentroidScale;  // 1152
  localparam int unsigned ObjEtMax = (1 << ObjEtWidth) - 1;
  localparam int unsigned ShapeMax = (1 << ShapeWidth) - 1;

  localparam entry_t EntryProbe = '0;
  localparam pool_t PoolProbe = '0;
  localparam int unsigned ShareSumWidth = $bits(EntryProbe.share_sum);
  localparam int unsigned WeightSumWidth = $bits(EntryProbe.weight_sum);
  localparam int unsigned WeightFrac = WeightSumWidth - ShareSumWidth;
  localparam int unsigned MomentWidth = $bits(EntryProbe.eta_moment);
  localparam int unsigned CoreWidth = $bits(EntryProbe.core_et);
  localparam int unsigned PoolEtaWidth = $bits(PoolProbe.eta_moment);
  localparam int unsigned PoolPhiWidth = $bits(PoolProbe.phi_moment);

  localparam int unsigned DphiWidth = PhiWidth;
  localparam int unsigned WeightWidth = FullSumWidth + WeightFrac;  // W, the weight sum
  localparam int unsigned EtaBaseWidth = WeightSumWidth + EtaWidth;
  localparam int unsigned ShiftWidth = FullSumWidth + DphiWidth;
  localparam int unsigned ClusterEtaWidth = PoolEtaWidth + WeightFrac + 2;  // signed
  localparam int unsigned ClusterPhiWidth = PoolPhiWidth + WeightFrac + 2;  // signed
  localparam int unsigned DenWidth = WeightWidth + 1;
  localparam int unsigned QuoWidth = 12;

  // The phi numerator carries an offset of 72 towers, 2304 W, so that it is never negative.
  localparam int unsigned PhiOffset = 2 * NumPhi * CentroidScale;
  localparam int unsigned EtaNumWidth = WeightWidth + 11;  // at most 1249 W
  localparam int unsigned PhiNumWidth = WeightWidth + 13;  // at most 4609 W
  localparam int unsigned ShapeNumWidth = CoreWidth + ShapeWidth - 1;

  // SEQUENCE
  typedef enum logic {
    Idle,
    Issue
  } state_e;

  state_e                 state_q;
  logic   [StepWidth-1:0] step_q;
  logic                   parity_q;
  logic   [          1:0] seeds_ready_q;
  logic   [          1:0] pools_ready_q;
  logic   [          1:0] ready;
  logic                   start;
  logic                   start_parity;

  assign ready        = seeds_ready_q & pools_ready_q;
  assign start        = state_q == Idle && |ready;
  assign start_parity = ready[1];
  assign read_en_o    = state_q == Issue;
  assign read_addr_o  = {parity_q, step_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= Idle;
      step_q        <= '0;
      parity_q      <= 1'b0;
      seeds_ready_q <= '0;
      pools_ready_q <= '0;
    end else begin
      if (seeds_done_i) begin
        seeds_ready_q[seeds_parity_i] <= 1'b1;
      end
      if (pools_done_i) begin
        pools_ready_q[pools_parity_i] <= 1'b1;
      end
      case (state_q)
        Idle: begin
          if (start) begin
            state_q                     <= Issue;
            parity_q                    <= start_parity;
            step_q                      <= '0;
            seeds_ready_q[start_parity] <= 1'b0;
            pools_ready_q[start_parity] <= 1'b0;
          end
        end
        default: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(NumSteps - 1)) begin
            state_q <= Idle;
          end
        end
      endcase
    end
  end

  // EVENT RESULTS
  logic     [ClusterCountWidth-1:0] count_q;
  sums_t                            sums_q;
  cct_tag_t                         tag_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      count_q <= ClusterCountWidth'($countones(present_i[start_parity]));
      sums_q  <= sums_i[start_parity];
      tag_q   <= tags_i[start_parity];
    end
  end

  // LANE PIPELINE CONTROL
  localparam int unsigned NumStages = 5;

  logic [NumStages:1]                valid_q;
  logic [NumStages:1][StepWidth-1:0] step_pipe_q;
  logic [NumStages:1]                parity_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:1], read_en_o};
    end
  end

  always_ff @(posedge clk_i) begin
    step_pipe_q   <= {step_pipe_q[NumStages-1:1], step_q};
    parity_pipe_q <= {parity_pipe_q[NumStages-1:1], parity_q};
  end

  // Wrapped phi difference
  function automatic logic [DphiWidth-1:0] wrap_dphi(phi_t to, phi_t from);
    int difference;
    difference = int'(to) - int'(from);
    if (difference >= int'(HalfPhi)) begin
      difference -= NumPhi;
    end else if (difference < -int'(HalfPhi)) begin
      difference += NumPhi;
    end
    return DphiWidth'(difference);
  endfunction

  typedef struct packed {
    phi_t                      phi;
    eta_t                      eta;
    logic [ShareSumWidth-1:0]  share_sum;
    logic [WeightSumWidth-1:0] weight_sum;
    logic [MomentWidth-1:0]    eta_moment;
    logic [MomentWidth-1:0]    phi_moment;
    logic                      share_sat;
    logic [CoreWidth-1:0]      core_et;
    logic [IsoWidth-1:0]       iso;
  } measure_t;  // store entry without the final label

  typedef struct packed {
    logic                    present;
    phi_t                    phi;
    eta_t                    eta;
    logic [FullSumWidth-1:0] et;
    logic                    zero;
    logic                    weightless;  // W = 0, centroid at the seed
    logic                    overflow;    // shape above its range
    logic [IsoWidth-1:0]     iso;
    logic                    sat;
  } object_t;

  typedef struct packed {
    logic                 parity;
    logic [StepWidth-1:0] step;
    logic                 last;
    object_t              object;
  } payload_t;

  logic     [NumLanes-1:0]               div_valid;
  logic     [NumLanes-1:0][QuoWidth-1:0] eta_quotient;
  logic     [NumLanes-1:0][QuoWidth-1:0] phi_quotient;
  logic     [NumLanes-1:0][QuoWidth-1:0] shape_quotient;
  payload_t [NumLanes-1:0]               payload;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    // LOOKUPS
    // The leading seed of its final label takes that pool. A pool whose label no seed
    // carries goes to the seed with that own label.
    measure_t entry2_q;
    logic     present2_q;
    pool_t    pool_lead2_q;
    pool_t    pool_own2_q;
    phi_t     lead_phi2_q;

    always_ff @(posedge clk_i) begin
      entry_t entry;
      label_id_t own;
      logic [IndexWidth-1:0] label;
      logic bank;
      logic present;
      logic take_lead;
      logic take_own;

      entry = read_data_i[lane];
      own = (label_id_t'(step_pipe_q[1]) << LaneIndexWidth) | label_id_t'(lane);
      label = IndexWidth'(entry.label.id);
      bank = parity_pipe_q[1];
      present = present_i[bank][own];
      take_lead = present && entry.label.valid && leads_i[bank][label].valid &&
          leads_i[bank][label].id == own;
      take_own = present && !leads_i[bank][own].valid;

      entry2_q.phi        <= entry.phi;
      entry2_q.eta        <= entry.eta;
      entry2_q.share_sum  <= entry.share_sum;
      entry2_q.weight_sum <= entry.weight_sum;
      entry2_q.eta_moment <= entry.eta_moment;
      entry2_q.phi_moment <= entry.phi_moment;
      entry2_q.share_sat  <= entry.share_sat;
      entry2_q.core_et    <= entry.core_et;
      entry2_q.iso        <= entry.iso;
      present2_q          <= present;
      pool_lead2_q        <= take_lead ? pools_i[bank][label] : '0;
      pool_own2_q         <= take_own ? pools_i[bank][own] : '0;
      lead_phi2_q         <= seed_phi_i[bank][label];
    end

    // ENERGY
    logic    [FullSumWidth-1:0] et3_q;
    logic    [ WeightWidth-1:0] weight3_q;
    logic    [EtaBaseWidth-1:0] eta_base3_q;
    logic    [   DphiWidth-1:0] dphi3_q;
    logic    [FullSumWidth-1:0] lead_et3_q;
    logic    [PoolEtaWidth-1:0] pool_eta3_q;
    logic    [ MomentWidth-1:0] share_eta3_q;
    logic    [ MomentWidth-1:0] share_phi3_q;
    logic    [PoolPhiWidth-1:0] lead_phi_moment3_q;
    logic    [PoolPhiWidth-1:0] own_phi_moment3_q;
    object_t                    object3_q;

    always_ff @(posedge clk_i) begin
      logic [WeightWidth-1:0] lead_weight;
      logic [WeightWidth-1:0] own_weight;
      lead_weight = WeightWidth'(pool_lead2_q.et) << WeightFrac;
      own_weight  = WeightWidth'(pool_own2_q.et) << WeightFrac;
      et3_q <= FullSumWidth'(entry2_q.share_sum) + pool_lead2_q.et + pool_own2_q.et;
      weight3_q <= WeightWidth'(entry2_q.weight_sum) + lead_weight + own_weight;
      eta_base3_q <= EtaBaseWidth'(entry2_q.weight_sum) * EtaBaseWidth'(entry2_q.eta);
      dphi3_q <= wrap_dphi(lead_phi2_q, entry2_q.phi);
      lead_et3_q <= pool_lead2_q.et;
      pool_eta3_q <= pool_lead2_q.eta_moment + pool_own2_q.eta_moment;
      share_eta3_q <= entry2_q.eta_moment;
      share_phi3_q <= entry2_q.phi_moment;
      lead_phi_moment3_q <= pool_lead2_q.phi_moment;
      own_phi_moment3_q <= pool_own2_q.phi_moment;

      object3_q <= '0;
      object3_q.present <= present2_q;
      object3_q.phi <= entry2_q.phi;
      object3_q.eta <= entry2_q.eta;
      object3_q.iso <= entry2_q.iso;
      object3_q.sat <= entry2_q.share_sat || pool_lead2_q.sat || pool_own2_q.sat;
    end

    logic [CoreWidth-1:0] core3_q;
    logic [CoreWidth-1:0] core4_q;
    logic [CoreWidth-1:0] core5_q;

    always_ff @(posedge clk_i) begin
      core3_q <= entry2_q.core_et;
      core4_q <= core3_q;
      core5_q <= core4_q;
    end

    // ETA MOMENT AND POOL SHIFT
    logic    [ClusterEtaWidth-1:0] eta_moment4_q;
    logic    [    WeightWidth-1:0] weight4_q;
    logic    [     ShiftWidth-1:0] shift4_q;
    logic    [    MomentWidth-1:0] share_phi4_q;
    logic    [   PoolPhiWidth-1:0] lead_phi_moment4_q;
    logic    [   PoolPhiWidth-1:0] own_phi_moment4_q;
    object_t                       object4_q;

    always_ff @(posedge clk_i) begin
      logic signed [ClusterEtaWidth-1:0] share_part;
      share_part = ClusterEtaWidth'($signed(share_eta3_q));
      eta_moment4_q <= ClusterEtaWidth'(eta_base3_q) + share_part +
          (ClusterEtaWidth'(pool_eta3_q) << WeightFrac);
      weight4_q <= weight3_q;
      shift4_q <= ShiftWidth'($signed({1'b0, lead_et3_q}) * $signed(dphi3_q));
      share_phi4_q <= share_phi3_q;
      lead_phi_moment4_q <= lead_phi_moment3_q;
      own_phi_moment4_q <= own_phi_moment3_q;
      object4_q <= object3_q;
      object4_q.et <= et3_q;
    end

    // PHI MOMENT AND ETA NUMERATOR
    logic    [ClusterPhiWidth-1:0] phi_moment5_q;
    logic    [    EtaNumWidth-1:0] eta_num5_q;
    logic    [    PhiNumWidth-1:0] phi_offset5_q;
    logic    [    WeightWidth-1:0] weight5_q;
    object_t                       object5_q;

    always_ff @(posedge clk_i) begin
      logic signed [ClusterPhiWidth-1:0] share_part;
      logic signed [ClusterPhiWidth-1:0] lead_part;
      logic signed [ClusterPhiWidth-1:0] shift_part;
      logic signed [ClusterPhiWidth-1:0] own_part;
      share_part = ClusterPhiWidth'($signed(share_phi4_q));
      lead_part  = ClusterPhiWidth'($signed(lead_phi_moment4_q));
      shift_part = ClusterPhiWidth'($signed(shift4_q));
      own_part   = ClusterPhiWidth'($signed(own_phi_moment4_q));
      // Pools weigh 32768 times their ET.
      phi_moment5_q <= share_part + ((lead_part + shift_part + own_part) <<< WeightFrac);
      eta_num5_q <= (EtaNumWidth'(eta_moment4_q) << (CentroidFrac + 1)) + EtaNumWidth'(weight4_q);
      // The offset and the rounding half are formed here, beside the phi moment, to keep the
      // operand stage to one add.
      phi_offset5_q <= PhiNumWidth'(weight4_q) * PhiNumWidth'(PhiOffset + 1);
      weight5_q <= weight4_q;
      object5_q <= object4_q;
      object5_q.sat <= object4_q.sat || object4_q.et > FullSumWidth'(ObjEtMax);
      object5_q.zero <= object4_q.et == '0;
      object5_q.weightless <= weight4_q == '0;
    end

    // DIVIDER OPERANDS
    // Empty clusters and absent labels divide zero by one. Store entries of absent labels hold
    // stale data. The centroids divide by the weight sum and the shape by the integer ET, and
    // either can be zero alone.
    logic                         zero;
    logic                         weightless;
    logic                         overflow;
    logic     [  PhiNumWidth-1:0] phi_num;
    logic     [     DenWidth-1:0] double_et;
    logic     [     DenWidth-1:0] double_weight;
    payload_t                     payload6;
    logic     [  EtaNumWidth-1:0] eta_num6_q;
    logic     [  PhiNumWidth-1:0] phi_num6_q;
    logic     [ShapeNumWidth-1:0] shape_num6_q;
    logic     [     DenWidth-1:0] double_weight6_q;
    logic     [ FullSumWidth-1:0] et6_q;
    payload_t                     payload6_q;
    logic                         valid6_q;

    always_comb begin
      zero = object5_q.zero || !object5_q.present;
      weightless = object5_q.weightless || !object5_q.present;
      double_et = DenWidth'(object5_q.et) << 1;
      double_weight = DenWidth'(weight5_q) << 1;
      overflow = DenWidth'(core5_q) >= double_et;
      phi_num = (PhiNumWidth'($signed(phi_moment5_q)) << (CentroidFrac + 1)) + phi_offset5_q;

      payload6 = '0;
      payload6.parity = parity_pipe_q[NumStages];
      payload6.step = step_pipe_q[NumStages];
      payload6.last = step_pipe_q[NumStages] == StepWidth'(NumSteps - 1);
      payload6.object = object5_q;
      payload6.object.overflow = overflow;
    end

    always_ff @(posedge clk_i) begin
      eta_num6_q       <= weightless ? '0 : eta_num5_q;
      phi_num6_q       <= weightless ? '0 : phi_num;
      double_weight6_q <= weightless ? DenWidth'(1) : double_weight;
      shape_num6_q     <= (zero || overflow) ? '0 : ShapeNumWidth'(core5_q) << (ShapeWidth - 1);
      et6_q            <= zero ? FullSumWidth'(1) : object5_q.et;
      payload6_q       <= payload6;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid6_q <= 1'b0;
      end else begin
        valid6_q <= valid_q[NumStages];
      end
    end

    // DIVIDERS
    // The three dividers run in step, so only the phi divider carries the payload.
    logic [1:0] side_valid;
    logic [1:0] side_payload;

    cct_div #(
        .NumWidth     (PhiNumWidth),
        .DenWidth     (DenWidth),
        .QuoWidth     (QuoWidth),
        .StepsPerStage(1),
        .payload_t    (payload_t)
    ) u_phi_div (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid6_q),
        .num_i    (phi_num6_q),
        .den_i    (double_weight6_q),
        .payload_i(payload6_q),
        .valid_o  (div_valid[lane]),
        .quo_o    (phi_quotient[lane]),
        .payload_o(payload[lane])
    );

    cct_div #(
        .NumWidth     (EtaNumWidth),
        .DenWidth     (DenWidth),
        .QuoWidth     (QuoWidth),
        .StepsPerStage(1),
        .payload_t    (logic)
    ) u_eta_div (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid6_q),
        .num_i    (eta_num6_q),
        .den_i    (double_weight6_q),
        .payload_i(valid6_q),
        .valid_o  (side_valid[0]),
        .quo_o    (eta_quotient[lane]),
        .payload_o(side_payload[0])
    );

    cct_div #(
        .NumWidth     (ShapeNumWidth),
        .DenWidth     (FullSumWidth),
        .QuoWidth     (QuoWidth),
        .StepsPerStage(1),
        .payload_t    (logic)
    ) u_shape_div (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid6_q),
        .num_i    (shape_num6_q),
        .den_i    (et6_q),
        .payload_i(valid6_q),
        .valid_o  (side_valid[1]),
        .quo_o    (shape_quotient[lane]),
        .payload_o(side_payload[1])
    );
  end

  // CLUSTER OBJECTS
  cct_cluster_entry_t [NumLabels-1:0] clusters_q;

  function automatic cct_cluster_entry_t finish(object_t item, logic [EtaCentroidWidth-1:0] eta,
                                                logic [QuoWidth-1:0] phi,
                                                logic [ShapeWidth-1:0] shape);
    cct_cluster_entry_t result;
    logic [QuoWidth:0] phi_sum;
    result  = '0;
    phi_sum = ((QuoWidth + 1)'(item.phi) << CentroidFrac) + (QuoWidth + 1)'(phi);
    if (phi_sum >= (QuoWidth + 1)'(2 * PhiRange)) begin
      phi_sum -= (QuoWidth + 1)'(2 * PhiRange);
    end else if (phi_sum >= (QuoWidth + 1)'(PhiRange)) begin
      phi_sum -= (QuoWidth + 1)'(PhiRange);
    end
    if (item.present) begin
      result.full_et = item.et;
      result.obj.valid = 1'b1;
      result.obj.sat = item.sat;
      result.obj.iso = item.iso;
      result.obj.et    = (item.et > FullSumWidth'(ObjEtMax)) ? ObjEtWidth'(ObjEtMax) :
          ObjEtWidth'(item.et);
      if (item.weightless) begin
        result.obj.eta16 = EtaCentroidWidth'(item.eta) << CentroidFrac;
        result.obj.phi16 = PhiCentroidWidth'(item.phi) << CentroidFrac;
      end else begin
        result.obj.eta16 = eta;
        result.obj.phi16 = PhiCentroidWidth'(phi_sum);
      end
      if (item.zero) begin
        result.obj.shape = '0;
      end else begin
        result.obj.shape = item.overflow ? ShapeWidth'(ShapeMax) : shape;
      end
    end
    return result;
  endfunction

  // Own label s is finished by lane s modulo 4 at step s / 4.
  cct_cluster_entry_t [NumLanes-1:0] finished_entry;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      finished_entry[lane] = finish(
        payload[lane].object,
        eta_quotient[lane][EtaCentroidWidth-1:0],
        phi_quotient[lane],
        shape_quotient[lane][ShapeWidth-1:0]
      );
    end
  end

  for (genvar label = 0; label < NumLabels; label++) begin : g_cluster
    localparam int unsigned Lane = label % NumLanes;
    localparam int unsigned Step = label / NumLanes;

    always_ff @(posedge clk_i) begin
      if (div_valid[Lane] && payload[Lane].step == StepWidth'(Step)) begin
        clusters_q[label] <= finished_entry[Lane];
      end
    end
  end

  assign clusters_o = clusters_q;

  // EVENT OUTPUT
  logic finished;

  assign finished = div_valid[0] && payload[0].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clusters_valid_o <= 1'b0;
      flag_valid_o     <= 1'b0;
    end else begin
      clusters_valid_o <= finished;
      flag_valid_o     <= finished;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finished) begin
      cluster_count_o       <= count_q;
      total_et_o            <= sums_q.total;
      unclustered_et_o      <= sums_q.unclustered;
      clusters_tag_o        <= tag_q;
      flag_o                <= '0;
      flag_o.slot           <= tag_q.seq[SlotIndexWidth-1:0];
      flag_o.flags.far_drop <= sums_q.far_drop;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !(&ready))
  else $error("two events ready for finalize at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seeds_done_i |-> !seeds_ready_q[seeds_parity_i])
  else $error("seed extraction done twice for one bank");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pools_done_i |-> !pools_ready_q[pools_parity_i])
  else $error("pools done twice for one bank");

  // Bank event age
  int unsigned age_q[2];
  logic output_parity_q;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < 2; bank++) begin
      age_q[bank] <= age_q[bank] + 1;
    end
    if (event_valid_i) begin
      age_q[event_parity_i] <= 2;
    end
    if (finished) begin
      output_parity_q <= payload[0].parity;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clusters_valid_o |-> age_q[output_parity_q] <= Budget)
  else $error("clusters later than the budget of %0d cycles", Budget);

  logic [FinishLatency-1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= FinishLatency'({start_q, start});
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clusters_valid_o == start_q[FinishLatency-1])
  else $error("finalize off its latency of %0d cycles", FinishLatency);

  // Dividers of each lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     g_lane[lane].side_valid == {2{div_valid[lane]}} &&
                     (!div_valid[lane] || g_lane[lane].side_payload == 2'b11))
    else $error("centroid and shape dividers out of step");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     div_valid[lane] |-> eta_quotient[lane] < QuoWidth'(NumEta * CentroidScale) &&
                     shape_quotient[lane] <= QuoWidth'(ShapeMax))
    else $error("centroid or shape quotient out of range");
  end
`endif

endmodule
