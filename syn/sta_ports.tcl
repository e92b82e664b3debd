set corners {WC BC}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# CONSTRAINTS
# The layout SDC as it stands, except that rst_ni gets no driving cell. The port is the end of the
# top-level reset tree, and the net behind it is timed as part of that ideal tree.
rename ::set_driving_cell ::set_driving_cell_sdc
proc ::set_driving_cell {args} {
  set ports [delete_from_list [lindex $args end] [get_ports -quiet rst_ni]]
  ::set_driving_cell_sdc {*}[lrange $args 0 end-1] $ports
}
read_sdc $::env(SDC)
rename ::set_driving_cell {}
rename ::set_driving_cell_sdc ::set_driving_cell

set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] != 1} {
  puts "Error: $::env(TOP) has no rst_ni port"
  exit 1
}
set sta_recovery_removal_checks_enabled 1
source [file join [file dirname [info script]] reset_tree.tcl]
# A unit whose rst_ni only qualifies its assertions keeps the port with nothing behind it, so it
# has no recovery or removal check. A tree that reaches logic but no flop is still an error.
set tree [reset_tree [[sta::top_instance] find_pin rst_ni]]
if {[llength [lindex $tree 2]] == 0 && [llength [lindex $tree 3]] == 0} {
  puts "sta reset pins 0"
  puts "sta reset buffers 0"
  puts "sta reset logic loads 0"
} else {
  assign_reset_tree $tree $corners
}

# REPORTS
# Paths from the data inputs and to the outputs are also listed on their own, and so are paths
# from an input straight to an output, along which the port budgets of two units add up.
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]
set ports $::env(PORTS)
foreach corner $corners {
  foreach {check group name} {max clk setup min clk hold max asynchronous recovery
      min asynchronous removal} {
    puts "sta path $corner $name"
    report_checks -corner $corner -path_delay $check -path_group $group -fields {slew cap fanout} \
      -digits 1
  }
  foreach {check name} {max setup min hold} {
    puts "sta path $corner inputs $name"
    report_checks -corner $corner -path_delay $check -from $data_inputs \
      -fields {slew cap fanout} -digits 1
    puts "sta path $corner outputs $name"
    report_checks -corner $corner -path_delay $check -to [all_outputs] \
      -fields {slew cap fanout} -digits 1
    puts "sta path $corner through $name"
    report_checks -corner $corner -path_delay $check -from $data_inputs -to [all_outputs] \
      -fields {slew cap fanout} -digits 1
  }
  # Named ports, each pattern on its own
  foreach pattern $ports {
    set inputs [get_ports -quiet -filter "direction == input" $pattern]
    set outputs [get_ports -quiet -filter "direction == output" $pattern]
    if {[llength $inputs] + [llength $outputs] == 0} {
      puts "Error: no port matches $pattern"
      exit 1
    }
    foreach {check name} {max setup min hold} {
      puts "sta path $corner port $pattern $name"
      if {[llength $inputs]} {
        report_checks -corner $corner -path_delay $check -from $inputs -fields {slew cap fanout} \
          -digits 1
      } else {
        report_checks -corner $corner -path_delay $check -to $outputs -fields {slew cap fanout} \
          -digits 1
      }
    }
  }
}
puts "sta end"
