# Timing of a synthesized unit before placement at one corner: setup at the slow corner (SETUP=1)
# or hold at the fast corner (SETUP=0).
# Environment: LIBS, LEFS, NETLISTS, DESIGN_NAME, SDC_FILE, UNITS, BLACK_BOXES, SETUP, REPORT,
# optionally MODEL (the unit's liberty timing model is written to MODEL_<corner>.lib), FANOUT
# (the nets of high fanout are listed there) and INPUT_MIN (read by the SDC).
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

# Resets are not buffered until placement, so the recovery and removal checks of asynchronous
# reset pins are left to the layout, where the flow builds the reset tree. Only those checks are
# off: every data path is timed, among them the reset synchronizer's port enable to the ports.
# The synchronizer's outputs are found here for the fanout listing below.
set sta_recovery_removal_checks_enabled 0
set reset_sources [get_cells -quiet -hierarchical u_reset_sync*sync_q*]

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

# Every failing endpoint with its worst path. A hold miss at a macro pin may be left to the
# layout's hold repair, but only if every failing path into that pin starts at a register, so
# those pins get all their failing paths.
proc start_kind {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set cell [get_cells -of_objects $pin]
  set ref [get_property $cell ref_name]
  foreach pattern $::env(BLACK_BOXES) {
    if {[string match $pattern $ref]} {
      return black_box
    }
  }
  if {[dict exists $::register_names [get_full_name $cell]]} {
    return register
  }
  return other
}

set written [dict create]
proc write_failing {check path} {
  set end [get_property $path endpoint]
  if {[$end is_top_level_port]} {
    set ref port
  } else {
    set ref [get_property [get_cells -of_objects $end] ref_name]
  }
  set start [get_property $path startpoint]
  set line [format "failing %s endpoint %s cell %s from %s start %s slack %.1f" $check \
    [get_full_name $end] $ref [get_full_name $start] [start_kind $start] \
    [get_property $path slack]]
  if {![dict exists $::written $line]} {
    dict set ::written $line 1
    puts $::report $line
  }
}

set macro_ends {}
set failing 0
foreach path [find_timing_paths -path_delay $delay -slack_max 0 -group_path_count 100000000 \
    -endpoint_path_count 1] {
  if {[get_property $path slack] >= 0} {
    continue
  }
  incr failing
  set end [get_property $path endpoint]
  if {!$setup && ![$end is_top_level_port] &&
      [string match fake* [get_property [get_cells -of_objects $end] ref_name]]} {
    lappend macro_ends $end
  } else {
    write_failing $check $path
  }
}
if {[llength $macro_ends] > 0} {
  foreach path [find_timing_paths -to $macro_ends -path_delay $delay -slack_max 0 \
      -group_path_count 100000000 -endpoint_path_count 100000] {
    if {[get_property $path slack] < 0} {
      write_failing $check $path
    }
  }
}
puts $report "$check failing endpoints $failing"
puts $report "input_min [expr {[info exists ::env(INPUT_MIN)] ? $::env(INPUT_MIN) : 0}]"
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

# Nets of high fanout, for the summary. The limit only marks them for the listing, after the
# resizer has run. The clock network is left out of the check, and reset nets are marked, so the
# summary can list them apart.
if {[info exists ::env(FANOUT)] && $::env(FANOUT) ne ""} {
  set fanout_limit 130
  set_max_fanout $fanout_limit [current_design]
  report_check_types -max_fanout -violators > $::env(FANOUT).raw

  # Reset nets: the reset port and the synchronizer outputs, through buffers and inverters
  set reset_drivers [dict create]
  set pending {}
  if {[get_ports -quiet rst_ni] ne ""} {
    dict set reset_drivers rst_ni 1
    lappend pending [get_nets -quiet rst_ni]
  }
  if {[llength $reset_sources] > 0} {
    foreach pin [get_pins -of_objects $reset_sources -filter "direction == output"] {
      dict set reset_drivers [get_full_name $pin] 1
      lappend pending [get_nets -of_objects $pin]
    }
  }
  while {[llength $pending] > 0} {
    set net [lindex $pending 0]
    set pending [lrange $pending 1 end]
    if {$net eq ""} {
      continue
    }
    set iterator [$net connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {![$pin is_leaf] || ![$pin is_load]} {
        continue
      }
      set cell [get_cells -of_objects $pin]
      if {![regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]} {
        continue
      }
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        if {![dict exists $reset_drivers [get_full_name $output]]} {
          dict set reset_drivers [get_full_name $output] 1
          lappend pending [get_nets -of_objects $output]
        }
      }
    }
    $iterator finish
  }

  set listing [open $::env(FANOUT) w]
  puts $listing "design $::env(DESIGN_NAME) fanout_limit $fanout_limit"
  set raw [open $::env(FANOUT).raw]
  foreach line [split [read $raw] "\n"] {
    if {[string first VIOLATED $line] < 0} {
      continue
    }
    if {![regexp {^(\S+)\s+\S+\s+(\d+)\s} $line -> name loads]} {
      error "fanout listing: unparsed line: $line"
    }
    if {[get_ports -quiet $name] ne ""} {
      set pin [sta::get_port_pin [get_ports $name]]
      set net $name
      set ref port
    } else {
      # A driver whose name does not resolve is still listed, as a data net
      set pin [get_pins -quiet $name]
      if {[llength $pin] == 1} {
        set net [get_full_name [get_nets -of_objects $pin]]
        set ref [get_property [get_cells -of_objects $pin] ref_name]
      } else {
        set pin ""
        set net unresolved
        set ref unresolved
      }
    }
    set kind data
    if {[dict exists $reset_drivers $name]} {
      set kind reset
    } elseif {$pin ne "" && [sta::is_clock $pin]} {
      set kind clock
    }
    puts $listing "net $net driver $name cell $ref loads $loads kind $kind"
  }
  close $raw
  puts $listing "end"
  close $listing
}
