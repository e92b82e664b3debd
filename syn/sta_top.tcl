define_corners $::env(CORNER)
foreach lib $::env(LIBS) {
  read_liberty -corner $::env(CORNER) $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# CONSTRAINTS
# Data pins are timed against an ideal clock with no external delay. The reset port is false-pathed
# because it is asynchronous to the clock and only the synchronizer samples it.
set clock_port [get_ports -quiet {clk clk_i}]
set reset_port [get_ports -quiet {rst_n rst_ni}]
if {[llength $clock_port] != 1 || [llength $reset_port] != 1} {
  puts "Error: no single clock and reset port on $::env(TOP)"
  exit 1
}
create_clock -name clk -period $::env(PERIOD) $clock_port
set data_inputs [delete_from_list [all_inputs] [list $clock_port $reset_port]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from $reset_port
set sta_recovery_removal_checks_enabled 1

# RESET TREE
# The synchronizer's last stage is the flop whose output reaches the reset pins.
source [file join [file dirname [info script]] reset_tree.tcl]
set reset_stages [get_cells -quiet -hierarchical *u_rst_sync*]
if {[llength $reset_stages] == 0} {
  puts "Error: no reset synchronizer cells found"
  exit 1
}
set reset_root {}
foreach stage $reset_stages {
  set clock_pin [$stage find_pin CLK]
  if {$clock_pin eq "NULL"} {
    continue
  }
  set pin_iterator [$stage pin_iterator]
  while {[$pin_iterator has_next]} {
    set pin [$pin_iterator next]
    if {[$pin is_driver]} {
      set tree [reset_tree $pin]
      if {[llength [lindex $tree 2]] > 0} {
        lappend reset_root $clock_pin $pin $tree
      }
    }
  }
  $pin_iterator finish
}
if {[llength $reset_root] != 3} {
  puts "Error: not exactly one synchronizer stage drives the reset pins"
  exit 1
}
lassign $reset_root reset_clock reset_output tree
set_assigned_delay -cell -corner $::env(CORNER) -max -from $reset_clock -to $reset_output \
  [expr {$::env(PERIOD) * $reset_max_fraction}]
set_assigned_delay -cell -corner $::env(CORNER) -min -from $reset_clock -to $reset_output \
  [expr {$::env(PERIOD) * $reset_min_fraction}]
puts "reset synchronizer last stage: [get_full_name $reset_output]"

# REPORTS
# Recovery and removal go to their own report at every corner. Setup goes to the main report at
# the slow corner only.
set reset_report [open $::env(RESET_REPORT) w]
puts $reset_report "sta corner $::env(CORNER)"
close $reset_report
sta::redirect_file_append_begin $::env(RESET_REPORT)
assign_reset_tree $tree [list $::env(CORNER)]
foreach {check name} {max recovery min removal} {
  puts "sta path $::env(CORNER) $name"
  report_checks -path_delay $check -path_group asynchronous -fields {fanout cap slew} -digits 1
}
puts "sta end"
sta::redirect_file_end
if {$::env(CORNER) ne "WC"} {
  exit 0
}

puts "macros: [llength [get_cells -hierarchical -filter {ref_name =~ fake*}]]"
report_checks -path_delay max -path_group clk -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout cap slew} -digits 1
report_wns -digits 1
report_tns -digits 1
report_check_types -max_slew -max_capacitance -violators

# Every endpoint with its slack, for the per-unit summary
sta::redirect_file_begin $::env(ENDPOINTS)
report_checks -path_delay max -path_group clk -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 1
sta::redirect_file_end
