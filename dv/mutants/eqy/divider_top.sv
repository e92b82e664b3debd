// Stand-alone cct_div with the widths of one instance of the design.
module divider_top #(
    parameter int unsigned NumWidth = 1,
    parameter int unsigned DenWidth = 1,
    parameter int unsigned QuoWidth = 1,
    parameter int unsigned StepsPerStage = 1,
    parameter int unsigned StepBits = 1,
    parameter int unsigned PayloadWidth = 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic [    NumWidth-1:0] num_i,
    input  logic [    DenWidth-1:0] den_i,
    input  logic [PayloadWidth-1:0] payload_i,
    output logic                    valid_o,
    output logic [    QuoWidth-1:0] quo_o,
    output logic [PayloadWidth-1:0] payload_o
);

  // The divider only delays its payload, so a vector of the same width stands in for the struct
  // of the instance.
  typedef logic [PayloadWidth-1:0] payload_t;

  cct_div #(
      .NumWidth     (NumWidth),
      .DenWidth     (DenWidth),
      .QuoWidth     (QuoWidth),
      .StepsPerStage(StepsPerStage),
      .StepBits     (StepBits),
      .payload_t    (payload_t)
  ) u_div (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .num_i    (num_i),
      .den_i    (den_i),
      .payload_i(payload_i),
      .valid_o  (valid_o),
      .quo_o    (quo_o),
      .payload_o(payload_o)
  );

endmodule
