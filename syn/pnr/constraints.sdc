# One clock of 2.5 ns on clk_i, or on clk for the top level. Every other port is timed against it
# with 20 % of the period as its latest and 5 % as its earliest external delay, in and out.
set clk_period 2500
set max_fraction 0.20
set min_fraction 0.05

set clock_port [get_ports -quiet clk_i]
if { [llength $clock_port] == 0 } {
  set clock_port [get_ports clk]
}
create_clock -name clk -period $clk_period $clock_port

# PORT DELAYS
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr { $clk_period * $max_fraction }] -clock clk $inputs
set_input_delay -min [expr { $clk_period * $min_fraction }] -clock clk $inputs
set_output_delay -max [expr { $clk_period * $max_fraction }] -clock clk $outputs
set_output_delay -min [expr { $clk_period * $min_fraction }] -clock clk $outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 $outputs
