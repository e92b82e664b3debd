`ifndef UNIT_CHECK_SVH
`define UNIT_CHECK_SVH

// FAILED CHECK
// Every failed check of a unit testbench goes through UNIT_FAIL, which prints the tag at the start
// of a line and ends the run with $fatal. The mutant runner counts a kill on this tag, so no other
// line of a unit testbench may print it. Errors in reading the stimulus stay plain $fatal calls,
// because no check has run.
`define UNIT_FAIL(message) \
  do begin \
    $display("UNIT CHECK FAILED: %s", message); \
    $fatal(1, "unit check failed"); \
  end while (0)

`endif
