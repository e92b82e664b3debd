source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# SIZE
# Fillers, decaps and well taps are not counted as cells.
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP} } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
puts "pnr cells $cells"
puts "pnr macros $macros"
puts "pnr flops [llength [all_registers -edge_triggered -cells]]"
puts "pnr latches [llength [all_registers -level_sensitive -cells]]"
puts "pnr reset pins [llength [all_registers -async_pins]]"
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
puts [format "pnr core %.1f" [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]]
report_design_area

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "pnr unrouted $unrouted"

# TIMING PER CORNER
# Recovery and removal run from rst_ni through the reset tree that the flow buffered, with the
# port's external delay and driving cell of the SDC.
set sta_recovery_removal_checks_enabled 1
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts "pnr path $corner $check"
    report_checks -path_delay $check -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1
  }
  foreach {check name} {max recovery min removal} {
    puts "pnr path $corner $name"
    report_checks -path_delay $check -path_group asynchronous -scenes $corner \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1
  }
}
