module cluster_wrap
  import cct_pkg::*;
#(
    parameter bit SmallBuild = 1'b0,
    localparam cct_cfg_t Cfg = SmallBuild ? CfgSmall : CfgLarge,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        delay_valid_i,
    input logic                        delay_first_i,
    input logic                        delay_last_i,
    input phi_t                        delay_phi_i,
    input cct_tower_t     [NumEta-1:0] delay_tower_i,
    input cct_own_label_t [NumEta-1:0] delay_own_i,
    input logic                        final_valid_i,
    input logic                        final_first_i,
    input logic                        final_last_i,
    input phi_t                        final_phi_i,
    input logic           [       6:0] final_index_i,
    input cct_label_t     [NumEta-1:0] final_label_i,
    input cct_tag_t                    final_tag_i,

    output logic                                  clusters_valid_o,
    output cct_cluster_entry_t [    MaxSeeds-1:0] clusters_o,
    output logic               [             6:0] cluster_count_o,
    output logic               [FullSumWidth-1:0] total_et_o,
    output logic               [FullSumWidth-1:0] unclustered_et_o,
    output cct_tag_t                              clusters_tag_o,
    output logic                                  flag_valid_o,
    output cct_flag_report_t                      flag_o
);

  // ROW TYPES
  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_label_t [NumEta-1:0] tower;
  } final_row_t;

  delay_row_t delay_row;
  final_row_t final_row;

  assign delay_row = '{
          first: delay_first_i,
          last: delay_last_i,
          phi: delay_phi_i,
          tower: delay_tower_i,
          own: delay_own_i
      };
  assign final_row = '{
          first: final_first_i,
          last: final_last_i,
          phi: final_phi_i,
          index: final_index_i,
          tower: final_label_i
      };

  cct_cluster #(
      .Cfg        (Cfg),
      .final_row_t(final_row_t),
      .delay_row_t(delay_row_t)
  ) u_cluster (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .delay_valid_i   (delay_valid_i),
      .delay_row_i     (delay_row),
      .final_valid_i   (final_valid_i),
      .final_row_i     (final_row),
      .final_tag_i     (final_tag_i),
      .clusters_valid_o(clusters_valid_o),
      .clusters_o      (clusters_o),
      .cluster_count_o (cluster_count_o),
      .total_et_o      (total_et_o),
      .unclustered_et_o(unclustered_et_o),
      .clusters_tag_o  (clusters_tag_o),
      .flag_valid_o    (flag_valid_o),
      .flag_o          (flag_o)
  );

endmodule
