foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# CONSTRAINTS
# Data pins are timed against an ideal clock with no external delay. The reset is left out
# because it is unbuffered before placement.
create_clock -name clk -period $::env(PERIOD) [get_ports clk_i]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]

# REPORTS
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
report_wns -digits 1
report_tns -digits 1
report_check_types -max_slew -max_capacitance -violators
