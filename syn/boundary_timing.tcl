# =============================================================================
# boundary_timing.tcl : setup paths through the unit boundary exceptions
# =============================================================================

# The ASAP7 libraries time some arcs from output pins, which the flow also
# leaves unreported.
suppress_msg 1212

# ---- Load the lane -----------------------------------------------------------

foreach library $::env(BOUNDARY_LIBS) {
  read_liberty $library
}
read_verilog $::env(BOUNDARY_NETLIST)
link_design dm_lane
read_sdc $::env(BOUNDARY_SDC)

# Resets are unbuffered before placement, as in the unit runs
foreach reset {rst_n presetn} {
  set_false_path -from [get_ports $reset]
}

set out [open $::env(BOUNDARY_OUT) w]

# ---- Helpers -----------------------------------------------------------------

# Leaf pin or lane port that drives the net on a hierarchical pin
proc leaf_driver {pin} {
  foreach candidate [get_fanin -to $pin -flat -pin_levels 1] {
    if {[get_property $candidate is_hierarchical]} {
      continue
    }
    if {[get_property $candidate direction] == "output" || [get_property $candidate is_port]} {
      return $candidate
    }
  }
  return ""
}

# A pin with no leaf load behind it, such as a stub input, has no fan-in of
# its own, so the driver is taken from the other pins of its outer net.
proc driver_of {pin} {
  set driver [leaf_driver $pin]
  if {$driver != ""} {
    return $driver
  }
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach other [get_pins -quiet -of_objects $net] {
      if {[get_full_name $other] == [get_full_name $pin]} {
        continue
      }
      if {![get_property $other is_hierarchical] && [get_property $other direction] == "output"} {
        return $other
      }
      set driver [leaf_driver $other]
      if {$driver != ""} {
        return $driver
      }
    }
  }
  return ""
}

# Latest arrival at a pin in ps, or "none" when no path reaches it
proc arrival_at {pin} {
  set driver [driver_of $pin]
  if {$driver == ""} {
    return none
  }
  set worst none
  foreach property {arrival_max_rise arrival_max_fall} {
    set value [get_property $driver $property]
    if {[string is double -strict $value] && ($worst == "none" || $value > $worst)} {
      set worst $value
    }
  }
  if {$worst == "none"} {
    return none
  }
  return [format %.1f $worst]
}

# Hierarchical pins of one instance port, every bit
proc port_pins {instance port} {
  set pins [list]
  foreach pin [get_pins -quiet -of_objects [get_cells -quiet $instance]] {
    set name [string map {\\ {}} [get_full_name $pin]]
    if {$name == "$instance/$port" || [string match "$instance/$port\\\[*\\\]" $name]} {
      lappend pins $pin
    }
  }
  return $pins
}

# ---- MLSE block --------------------------------------------------------------

# The block keeps only its load-enabled input registers here, so an input with
# no load inside (later tables, shifts, margins) ends untimed. The fan-in cone
# of those inputs marks the exception bits that reach them, and every input
# of u_mlse in that cone gets its arrival. make synth-mlse times the rest of
# the block with 416 ps at the MLSE inputs.
set block [get_cells -quiet -hierarchical *u_block]
if {[llength $block] != 1} {
  puts $out "error MLSE block instance not found"
  close $out
  exit 1
}
set untimed_drivers [list]
foreach pin [get_pins -of_objects $block -filter "direction == input"] {
  if {[leaf_driver $pin] != ""} {
    continue
  }
  set driver [driver_of $pin]
  if {$driver != ""} {
    lappend untimed_drivers $driver
  }
}
set block_cone [dict create]
if {[llength $untimed_drivers] > 0} {
  foreach pin [get_fanin -to $untimed_drivers -flat] {
    dict set block_cone [get_full_name $pin] 1
  }
}
foreach pin [get_pins -of_objects [get_cells u_mlse] -filter "direction == input"] {
  set driver [driver_of $pin]
  if {[get_full_name $pin] == "u_mlse/clk" || $driver == ""
      || ![dict exists $block_cone [get_full_name $driver]]} {
    continue
  }
  puts $out [format "block\t%s\t%s" [get_full_name $pin] [arrival_at $pin]]
}

# ---- Exceptions --------------------------------------------------------------

set exceptions [open $::env(BOUNDARY_EXCEPTIONS) r]
set count 0
while {[gets $exceptions line] >= 0} {
  set text [string trim [lindex [split $line "#"] 0]]
  if {$text == ""} {
    continue
  }
  set instance [lindex $text 0]
  set port     [lindex $text 1]
  incr count
  set pins [port_pins $instance $port]
  if {[llength $pins] == 0} {
    puts $out [format "missing\t%s\t%s" $instance $port]
    continue
  }

  foreach pin $pins {
    set slack none
    set start -
    set end -
    set paths [find_timing_paths -path_delay max -through $pin -group_path_count 1]
    if {[llength $paths] > 0} {
      set path  [lindex $paths 0]
      set slack [format %.1f [get_property $path slack]]
      set start [get_full_name [get_property $path startpoint]]
      set end   [get_full_name [get_property $path endpoint]]
    }
    set arrival [arrival_at $pin]
    set driver [driver_of $pin]
    set reaches [expr {$driver != "" && [dict exists $block_cone [get_full_name $driver]] ? "block" : "-"}]
    puts $out [format "bit\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s" $instance $port \
                 [string map {\\ {}} [get_full_name $pin]] $slack $arrival $start $end $reaches]
  }
}
close $exceptions

puts $out [format "done\t%d" $count]
close $out
