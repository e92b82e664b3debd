// Prints the widths of every cct_div instance at elaboration.
module divider_probe #(
    parameter int unsigned NumWidth = 1,
    parameter int unsigned DenWidth = 1,
    parameter int unsigned QuoWidth = 1,
    parameter int unsigned StepsPerStage = 1,
    parameter int unsigned StepBits = 1,
    parameter int unsigned PayloadWidth = 1
) ();

  $info(
      "divider %m NumWidth=%0d DenWidth=%0d QuoWidth=%0d StepsPerStage=%0d StepBits=%0d PayloadWidth=%0d",
      NumWidth, DenWidth, QuoWidth, StepsPerStage, StepBits, PayloadWidth);

endmodule

bind cct_div divider_probe #(
    .NumWidth     (NumWidth),
    .DenWidth     (DenWidth),
    .QuoWidth     (QuoWidth),
    .StepsPerStage(StepsPerStage),
    .StepBits     (StepBits),
    .PayloadWidth ($bits(payload_t))
) u_probe ();
