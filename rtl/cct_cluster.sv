// Tower split among seeds and cluster properties for one event per slot.
module cct_cluster
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type final_row_t = logic,
    parameter type delay_row_t = logic,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk_i,
    input logic rst_ni,

    // Seed unit delay line
    input logic       delay_valid_i,
    input delay_row_t delay_row_i,

    // Final-label readout from the queue
    input logic       final_valid_i,
    input final_row_t final_row_i,
    input cct_tag_t   final_tag_i,

    // Clusters of one event
    output logic                                       clusters_valid_o,
    output cct_cluster_entry_t [         MaxSeeds-1:0] clusters_o,
    output logic               [ClusterCountWidth-1:0] cluster_count_o,
    output logic               [     FullSumWidth-1:0] total_et_o,
    output logic               [     FullSumWidth-1:0] unclustered_et_o,
    output cct_tag_t                                   clusters_tag_o,

    // Far-drop flag
    output logic             flag_valid_o,
    output cct_flag_report_t flag_o
);

  // SCHEDULE
  localparam int unsigned DelayRowEarliest = 110;  // delay-line row 0
  localparam int unsigned DelayRowLatest = 112;
  localparam int unsigned ReadoutEarliest = 412;  // final-label readout row 0
  localparam int unsigned ReadoutLatest = 428;
  localparam int unsigned ClusterMargin = 24;  // clusters valid before T0+L-24
  localparam int unsigned ClustersDeadline = Cfg.latency - ClusterMargin;
  localparam int unsigned ShareOffset = 16;  // first readout row to share row 0, after the split
  localparam int unsigned RowLatency = 1;  // final-label row to its readout row
  localparam int unsigned DelayEvents = 5;  // events held in the delay line
  localparam int unsigned HaloRows = (ReadoutRows - NumPhi) / 2;

  // Rows 0 to 3 are read a second time at the end of the readout, so they set the margin.
  localparam int LastRead = int'(ReadoutLatest + ReadoutRows - HaloRows);
  localparam int Overwrite = int'(DelayRowEarliest + DelayEvents * SlotCycles);
  localparam int DelayMargin = Overwrite - LastRead;

  // INTERFACE TYPES
  localparam int unsigned SplitReach = 2;  // 5x5 window
  localparam int unsigned NumPositions = (2 * SplitReach + 1) * (2 * SplitReach + 1);
  localparam int unsigned PositionWidth = $clog2(NumPositions);
  localparam int unsigned WeightFrac = CentroidWeightFrac;
  localparam int unsigned WeightWidth = EtWidth + WeightFrac;

  typedef struct packed {
    cct_label_t     label;  // final label
    cct_own_label_t own;
    cct_tower_t     tower;  // subtracted
  } readout_tower_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    logic [RowIndexWidth-1:0]    index;
    logic                        parity;  // event number modulo 2 at this unit
    readout_tower_t [NumEta-1:0] tower;
  } readout_row_t;

  typedef struct packed {
    logic                     valid;
    logic [PositionWidth-1:0] position;  // seed within the tower's 5x5 window
    et_t                      part;
    logic [WeightWidth-1:0]   weight;    // centroid weight, part with fraction bits
  } share_t;

  typedef struct packed {
    cct_label_t     label;
    cct_own_label_t own;
    cct_tower_t     tower;
    share_t [1:0]   share;  // [0] leading candidate, [1] second
  } share_tower_t;

  typedef struct packed {
    logic                      first;
    logic                      last;
    phi_t                      phi;
    logic [RowIndexWidth-1:0]  index;
    logic                      parity;
    share_tower_t [NumEta-1:0] tower;
  } share_row_t;

  // SIGNALS
  logic                        readout_valid;
  readout_row_t                readout_row;
  logic                        event_valid;
  logic                        event_parity;
  cct_tag_t                    event_tag;
  phi_t         [MaxSeeds-1:0] seed_phi;
  logic                        share_valid;
  share_row_t                  share_row;

  // DELAY LINE
  cct_split_delay #(
      .Cfg        (Cfg),
      .DelayEvents(DelayEvents),
      .delay_row_t(delay_row_t),
      .final_row_t(final_row_t),
      .out_row_t  (readout_row_t)
  ) u_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .delay_valid_i (delay_valid_i),
      .delay_row_i   (delay_row_i),
      .final_valid_i (final_valid_i),
      .final_row_i   (final_row_i),
      .final_tag_i   (final_tag_i),
      .row_valid_o   (readout_valid),
      .row_o         (readout_row),
      .event_valid_o (event_valid),
      .event_parity_o(event_parity),
      .event_tag_o   (event_tag),
      .seed_phi_o    (seed_phi)
  );

  // SPLIT
  cct_split #(
      .Cfg         (Cfg),
      .ShareLatency(ShareOffset - RowLatency),
      .in_row_t    (readout_row_t),
      .out_row_t   (share_row_t)
  ) u_split (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (readout_valid),
      .in_row_i   (readout_row),
      .out_valid_o(share_valid),
      .out_row_o  (share_row)
  );

  // PROPERTIES
  cct_props #(
      .Cfg        (Cfg),
      .Budget     (ClustersDeadline - ReadoutLatest),
      .ShareOffset(ShareOffset),
      .in_row_t   (share_row_t)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (share_valid),
      .in_row_i        (share_row),
      .event_valid_i   (event_valid),
      .event_parity_i  (event_parity),
      .event_tag_i     (event_tag),
      .seed_phi_i      (seed_phi),
      .clusters_valid_o(clusters_valid_o),
      .clusters_o      (clusters_o),
      .cluster_count_o (cluster_count_o),
      .total_et_o      (total_et_o),
      .unclustered_et_o(unclustered_et_o),
      .clusters_tag_o  (clusters_tag_o),
      .flag_valid_o    (flag_valid_o),
      .flag_o          (flag_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");
    assert (ReadoutEarliest > DelayRowLatest + NumPhi)
    else $fatal(1, "readout starts before the delay line is written");
    assert (DelayMargin > 0)
    else $fatal(1, "delay line overwritten before its last read, margin %0d", DelayMargin);
  end

`endif

endmodule
