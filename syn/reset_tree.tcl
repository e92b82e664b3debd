# RESET TREE MODEL
# Before layout the synchronized reset is one unbuffered net, and its computed delay and slew would
# be those of a single driver on every reset pin. The tree is therefore timed as an ideal network:
# its buffers, inverters and wires add no delay, and every pin of it has reset_slew. The budget
# for the whole tree, from the clock edge at the synchronizer's last stage to each reset pin, is the
# layout SDC's port budget. In a unit that budget is the input delay of rst_ni. In the whole design
# it is assigned to the clock-to-output arc of the synchronizer's last stage.
set reset_slew 320   ;# ps, the library's max_transition, which layout repairs the tree to
set reset_max_fraction 0.20
set reset_min_fraction 0.05
set reset_pin_names {RESETN SETN}

# Walks the tree from a driver pin or an input port. Returns the tree's pins, its buffer and
# inverter arcs as input and output pairs, its asynchronous reset and set pins, and any other load,
# where the reset is used as logic.
proc reset_tree {root} {
  global reset_pin_names
  set drivers [list $root]
  set pins [list $root]
  set arcs {}
  set leaves {}
  set logic {}
  for {set index 0} {$index < [llength $drivers]} {incr index} {
    set iterator [[lindex $drivers $index] connected_pin_iterator]
    while {[$iterator has_next]} {
      set load [$iterator next]
      if {![$load is_load] || [$load is_hierarchical]} {
        continue
      }
      if {[$load is_top_level_port]} {
        lappend logic $load
        continue
      }
      set instance [$load instance]
      set cell [$instance liberty_cell]
      if {$cell ne "NULL" && [[$load liberty_port] name] in $reset_pin_names} {
        lappend leaves $load
        lappend pins $load
      } elseif {$cell ne "NULL" && ([$cell is_buffer] || [$cell is_inverter])} {
        set pin_iterator [$instance pin_iterator]
        while {[$pin_iterator has_next]} {
          set output [$pin_iterator next]
          if {[$output is_driver]} {
            lappend arcs $load $output
            lappend pins $load $output
            lappend drivers $output
          }
        }
        $pin_iterator finish
      } else {
        lappend logic $load
      }
    }
    $iterator finish
  }
  return [list $pins $arcs $leaves $logic]
}

# Assigns the ideal model to a tree at every corner and reports its size.
proc assign_reset_tree {tree corners} {
  global reset_slew
  lassign $tree pins arcs leaves logic
  if {[llength $leaves] == 0} {
    puts "Error: the reset tree reaches no reset or set pin"
    exit 1
  }
  foreach corner $corners {
    set_assigned_transition -corner $corner $reset_slew $pins
    foreach {from to} $arcs {
      set_assigned_delay -cell -corner $corner -from $from -to $to 0
    }
  }
  puts "sta reset pins [llength $leaves]"
  puts "sta reset buffers [expr {[llength $arcs] / 2}]"
  puts "sta reset logic loads [llength $logic]"
  foreach load [lrange $logic 0 9] {
    puts "  [get_full_name $load]"
  }
}
