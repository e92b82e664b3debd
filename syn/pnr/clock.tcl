# LIBRARIES AND LAYOUT
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner $::env(CORNER)
set tag [dict get {WC SS BC FF} $corner]
foreach name [list SEQ_RVT_${tag}_nldm_220123.lib SIMPLE_RVT_${tag}_nldm_211120.lib.gz \
    INVBUF_RVT_${tag}_nldm_220122.lib.gz AO_RVT_${tag}_nldm_211120.lib.gz \
    OA_RVT_${tag}_nldm_211120.lib.gz] {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
set results $::env(RESULTS)
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef
report_tns

# INSERTION DELAY
# Arrival of the rising clock edge at every register clock pin, and separately at the flops with an
# asynchronous reset or set, which are the endpoints of the removal check.
set reset_cells {}
foreach pin [all_registers -async_pins] {
  dict set reset_cells [get_full_name [get_cells -of_objects $pin]] 1
}
foreach group {all reset} {
  set count($group) 0
}
foreach pin [all_registers -clock_pins] {
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  set name [get_full_name $pin]
  set groups {all}
  if {[dict exists $reset_cells [get_full_name [get_cells -of_objects $pin]]]} {
    lappend groups reset
  }
  foreach group $groups {
    if {$count($group) == 0 || $late > $latest($group)} {
      set latest($group) $late
      set latest_pin($group) $name
    }
    if {$count($group) == 0 || $early < $earliest($group)} {
      set earliest($group) $early
      set earliest_pin($group) $name
    }
    incr count($group)
  }
}
foreach group {all reset} {
  # A unit whose rst_ni only qualifies its assertions has no reset flops
  if {$group eq "reset" && $count(reset) == 0 && [llength [all_registers -async_pins]] == 0} {
    puts "clock $corner reset pins 0"
    continue
  }
  if {$count($group) == 0} {
    puts "Error: no $group clock pins"
    exit 1
  }
  puts [format "clock %s %s pins %d earliest %.1f %s latest %.1f %s spread %.1f" $corner $group \
    $count($group) $earliest($group) $earliest_pin($group) $latest($group) $latest_pin($group) \
    [expr {$latest($group) - $earliest($group)}]]
}

# SKEW BETWEEN TIMED PAIRS
puts "clock $corner skew"
report_clock_skew -digits 1
puts "clock end"
