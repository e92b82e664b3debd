// Small build of the clustering trigger processor.
module cct_top_small
  import cct_pkg::*;
#(
    localparam cct_cfg_t Cfg = CfgSmall,
    localparam int unsigned NumLanes = Cfg.num_lanes
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input  logic [NumLanes-1:0]                lane_valid_i,
    input  logic [NumLanes-1:0]                lane_start_i,
    output logic [OutWidth-1:0]                out_tdata_o,
    output logic                               out_tvalid_o,
    input  logic                               out_tready_i,
    output logic                               out_tlast_o,
    output logic [SpyWidth-1:0]                spy_tdata_o,
    output logic                               spy_tvalid_o,
    input  logic                               spy_tready_i,
    output logic                               spy_tlast_o,
    input  logic [        15:0]                s_axil_awaddr,
    input  logic                               s_axil_awvalid,
    output logic                               s_axil_awready,
    input  logic [        31:0]                s_axil_wdata,
    input  logic [         3:0]                s_axil_wstrb,
    input  logic                               s_axil_wvalid,
    output logic                               s_axil_wready,
    output logic [         1:0]                s_axil_bresp,
    output logic                               s_axil_bvalid,
    input  logic                               s_axil_bready,
    input  logic [        15:0]                s_axil_araddr,
    input  logic                               s_axil_arvalid,
    output logic                               s_axil_arready,
    output logic [        31:0]                s_axil_rdata,
    output logic [         1:0]                s_axil_rresp,
    output logic                               s_axil_rvalid,
    input  logic                               s_axil_rready
);

  cct_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_data_i   (lane_data_i),
      .lane_valid_i  (lane_valid_i),
      .lane_start_i  (lane_start_i),
      .out_tdata_o   (out_tdata_o),
      .out_tvalid_o  (out_tvalid_o),
      .out_tready_i  (out_tready_i),
      .out_tlast_o   (out_tlast_o),
      .spy_tdata_o   (spy_tdata_o),
      .spy_tvalid_o  (spy_tvalid_o),
      .spy_tready_i  (spy_tready_i),
      .spy_tlast_o   (spy_tlast_o),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

endmodule
