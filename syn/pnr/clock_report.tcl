# =============================================================================
# clock_report.tcl  Clock arrival at registers, gates and macro pins
# =============================================================================

# Sourced by signoff_report.tcl with the extracted parasitics loaded. Late
# arrivals are those of the WC corner and early ones those of BC, in ps.

set rpt $::env(REPORTS_DIR)/6_clock.rpt

proc late_arrival {pin} {
  return [get_property $pin arrival_max_rise]
}

proc early_arrival {pin} {
  return [get_property $pin arrival_min_rise]
}

# A macro is a block in the LEF, as in the cell count
proc is_macro_cell {cell} {
  return [[[sta::sta_to_db_inst $cell] getMaster] isBlock]
}

# Driver of the net at an input pin, or nothing at a port
proc driver_of {pin} {
  foreach other [get_pins -of_objects [get_nets -of_objects $pin]] {
    if {[get_property $other direction] eq "output"} {
      return $other
    }
  }
  return ""
}

# Buffers and inverters between a clock pin and the gate or port before it
proc clock_path {pin} {
  set cells {}
  set gate ""
  while {1} {
    set driver [driver_of $pin]
    if {$driver eq ""} {
      break
    }
    set cell [get_cells -of_objects $driver]
    if {[get_property $cell is_clock_gate]} {
      set gate $cell
      break
    }
    if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
      break
    }
    lappend cells [get_property $cell ref_name]
    set pin [lindex [get_pins -of_objects $cell -filter "direction == input"] 0]
  }
  return [list $gate $cells]
}

# Clock input of a gate: the input that is not its enable or test enable
proc gate_clock_pin {gate} {
  foreach pin [get_pins -of_objects $gate -filter "direction == input"] {
    if {[get_property $pin is_clock]} {
      return $pin
    }
  }
  return ""
}

proc range_line {out name pins} {
  if {[llength $pins] == 0} {
    puts $out [format "%-14s %6d %8s %8s %8s %8s" $name 0 - - - -]
    return
  }
  set lates  [lsort -real [lmap pin $pins {late_arrival $pin}]]
  set earlys [lsort -real [lmap pin $pins {early_arrival $pin}]]
  puts $out [format "%-14s %6d %8.1f %8.1f %8.1f %8.1f" $name [llength $pins] \
    [lindex $lates 0] [lindex $lates end] [lindex $earlys 0] [lindex $earlys end]]
}

# -----------------------------------------------------------------------------
# Sinks of the tree
# -----------------------------------------------------------------------------

# The write clock of a register-file macro launches nothing, so it is no
# register clock pin to the timer. Macro clock pins are taken from the macros.
set register_pins {}
foreach pin [all_registers -clock_pins] {
  if {![is_macro_cell [get_cells -of_objects $pin]]} {
    lappend register_pins $pin
  }
}

set macros {}
set macro_pins {}
foreach cell [get_cells -hierarchical *] {
  if {[is_macro_cell $cell]} {
    lappend macros $cell
    lappend macro_pins {*}[get_pins -of_objects $cell -filter "direction == input && is_clock == 1"]
  }
}

set macro_gates {}
set macro_rows {}
foreach pin $macro_pins {
  lassign [clock_path $pin] gate cells
  if {$gate ne ""} {
    lappend macro_gates [get_full_name $gate]
  }
  lappend macro_rows [list $pin $gate $cells]
}
set macro_gates [lsort -unique $macro_gates]

set macro_gate_pins {}
set other_gate_pins {}
set macro_enables {}
set other_enables {}
foreach gate [get_cells -hierarchical -filter "is_clock_gate == 1" *] {
  set clock [gate_clock_pin $gate]
  set enables [get_pins -of_objects $gate -filter "direction == input && name == ENA"]
  if {[get_full_name $gate] in $macro_gates} {
    lappend macro_gate_pins $clock
    lappend macro_enables {*}$enables
  } else {
    lappend other_gate_pins $clock
    lappend other_enables {*}$enables
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

set out [open $rpt w]

puts $out "== arrival"
puts $out [format "%-14s %6s %8s %8s %8s %8s" pins count "WC min" "WC max" "BC min" "BC max"]
range_line $out registers $register_pins
range_line $out macro_pins $macro_pins
range_line $out macro_gates $macro_gate_pins
range_line $out other_gates $other_gate_pins

puts $out "== enable slack"
puts $out [format "%-14s %8s %8s" gates setup hold]
foreach {name pins} [list macro_gates $macro_enables other_gates $other_enables] {
  if {[llength $pins] == 0} {
    puts $out [format "%-14s %8s %8s" $name - -]
    continue
  }
  set setup [lindex [lsort -real [lmap pin $pins {get_property $pin slack_max}]] 0]
  set hold  [lindex [lsort -real [lmap pin $pins {get_property $pin slack_min}]] 0]
  puts $out [format "%-14s %8.1f %8.1f" $name $setup $hold]
}

# Worst slack of the two corners on paths into and out of the macros
proc worst_path_slack {direction delay macros} {
  set paths [find_timing_paths -$direction $macros -path_delay $delay -group_path_count 1]
  if {[llength $paths] == 0} {
    return -
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

puts $out "== macro paths"
puts $out [format "%-14s %8s %8s" paths setup hold]
foreach {name direction} {into to out_of from} {
  if {[llength $macros] == 0} {
    puts $out [format "%-14s %8s %8s" $name - -]
    continue
  }
  puts $out [format "%-14s %8s %8s" $name [worst_path_slack $direction max $macros] \
    [worst_path_slack $direction min $macros]]
}

puts $out "== macro pins"
foreach row $macro_rows {
  lassign $row pin gate cells
  set gate_name [expr {$gate eq "" ? "-" : [get_full_name $gate]}]
  set counts {}
  foreach cell [lsort -unique $cells] {
    lappend counts "[llength [lsearch -all -exact $cells $cell]]x$cell"
  }
  puts $out [format "%s gate %s late %.1f early %.1f cells %d %s" [get_full_name $pin] \
    $gate_name [late_arrival $pin] [early_arrival $pin] [llength $cells] [join $counts ,]]
}

puts $out "== end"
close $out
