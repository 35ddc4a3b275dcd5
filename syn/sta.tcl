# Timing of a synthesized unit before placement at one corner: setup at the slow corner (SETUP=1)
# or hold at the fast corner (SETUP=0).
# Environment: LIBS, LEFS, NETLISTS, DESIGN_NAME, SDC_FILE, UNITS, BLACK_BOXES, SETUP, REPORT
# and optionally MODEL (the unit's liberty timing model is written to MODEL_<corner>.lib).
foreach lib $::env(LIBS) {
  read_liberty $lib
}
foreach lef $::env(LEFS) {
  read_lef $lef
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design -hier $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets are not buffered until placement, so only data pins are timed here. That covers the
# reset port and the top level's reset synchronizer, whose output drives 18,644 pins through one
# buffer before the flow builds its tree. The routed blocks time both.
set_false_path -from [get_ports rst_ni]
set reset_sources [get_cells -quiet -hierarchical u_reset_sync*sync_q*]
if {[llength $reset_sources] > 0} {
  set_false_path -from $reset_sources
}

# Synthesis leaves nets of high fanout on one small driver (a register feeding a 2,048-bit mux
# select, or a net that crosses a unit boundary, which the mapper buffers on neither side).
# We let the resizer fix slew, capacitance and fanout as the flow would before placement, and
# change nothing for timing. Without placement it resizes drivers but inserts no buffers.
repair_design

set setup $::env(SETUP)
set check [expr {$setup ? "setup" : "hold"}]
set delay [expr {$setup ? "max" : "min"}]
set report [open $::env(REPORT) w]

proc unit_of {name} {
  set name [string map {\\ ""} $name]
  foreach unit $::env(UNITS) {
    if {[string first "$unit/" $name] == 0 || [string first "$unit." $name] == 0 ||
        $name eq $unit} {
      return $unit
    }
  }
  return top
}

# Worst slack over the path ends of one search. The search frees its path ends at the next
# call, so each result is read before another search runs.
proc worst_slack {args} {
  set paths [find_timing_paths {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format %.1f $worst]
}

set units [concat $::env(UNITS) top]
foreach unit $units {
  dict set cells $unit 0
  dict set area $unit 0.0
  dict set macros $unit 0
  dict set macro_area $unit 0.0
  dict set endpoints $unit {}
}
set register_names [dict create]
foreach cell [all_registers -cells] {
  dict set register_names [get_full_name $cell] 1
}

# Area and sequential endpoints per unit
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_lib_cells -of_objects $cell -quiet]
  if {$lib_cell eq "" || $lib_cell eq "NULL"} {
    continue
  }
  set name [get_full_name $cell]
  set unit [unit_of $name]
  set ref [get_name $lib_cell]
  set cell_area [get_property $lib_cell area]
  set macro 0
  foreach pattern $::env(BLACK_BOXES) {
    if {[string match $pattern $ref]} {
      set macro 1
    }
  }
  if {$macro} {
    dict incr macros $unit
    dict set macro_area $unit [expr {[dict get $macro_area $unit] + $cell_area}]
    dict lappend endpoints $unit $cell
  } else {
    dict incr cells $unit
    dict set area $unit [expr {[dict get $area $unit] + $cell_area}]
    if {[dict exists $register_names $name]} {
      dict lappend endpoints $unit $cell
    }
  }
}

puts $report "design $::env(DESIGN_NAME) $check"
if {$setup} {
  foreach unit $units {
    puts $report [format "unit %s cells %d area %.1f macros %d macro_area %.1f" $unit \
      [dict get $cells $unit] [dict get $area $unit] [dict get $macros $unit] \
      [dict get $macro_area $unit]]
  }
}

# Worst path ending in each unit
foreach unit $units {
  set inside [dict get $endpoints $unit]
  if {[llength $inside] == 0} {
    dict set slack $unit none
  } else {
    dict set slack $unit [worst_slack -to $inside -path_delay $delay]
  }
  dict set between $unit none
}

# Paths between units cross a unit's boundary pins. A search with -from or -through redoes the
# arrivals of the whole design, so we run one such search for every boundary and sort each
# endpoint's worst crossing path to the unit that holds the endpoint (outputs are timed below).
set boundary {}
foreach unit $::env(UNITS) {
  set boundary [concat $boundary [get_pins -quiet -of_objects [get_cells $unit]]]
}
if {[llength $boundary] > 0} {
  foreach path [find_timing_paths -through $boundary -path_delay $delay \
      -group_path_count 100000000 -endpoint_path_count 1] {
    set endpoint [get_full_name [get_property $path endpoint]]
    if {[string first "/" $endpoint] < 0} {
      continue
    }
    set unit [unit_of $endpoint]
    set path_slack [get_property $path slack]
    set worst [dict get $between $unit]
    if {$worst eq "none" || $path_slack < $worst} {
      dict set between $unit $path_slack
    }
  }
}
foreach unit $units {
  set worst [dict get $between $unit]
  if {$worst ne "none"} {
    set worst [format %.1f $worst]
  }
  puts $report "$check $unit slack [dict get $slack $unit] between $worst"
}
puts $report "$check outputs slack [worst_slack -to [all_outputs] -path_delay $delay]"
puts $report "$check worst slack [worst_slack -path_delay $delay]"
close $report

report_checks -path_delay $delay -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > $::env(REPORT).paths
foreach unit $units {
  set inside [dict get $endpoints $unit]
  if {[llength $inside] > 0} {
    report_checks -to $inside -path_delay $delay -fields {fanout cap slew} -digits 1 \
      >> $::env(REPORT).paths
  }
}

if {[info exists ::env(MODEL)] && $::env(MODEL) ne ""} {
  set corner [expr {$setup ? "WC" : "BC"}]
  write_timing_model -library_name $::env(DESIGN_NAME)_$corner $::env(MODEL)_$corner.lib
}
