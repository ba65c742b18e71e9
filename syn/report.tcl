source $::env(SCRIPTS_DIR)/load.tcl

# any figure that cannot be read fails the run
proc fail { message } {
  puts "report: $message"
  exit 1
}

if { [file exists $::env(RESULTS_DIR)/6_final.odb] } {
  load_design 6_final.odb 6_final.sdc
  set stage route
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    fail "extracted parasitics $spef missing"
  }
  read_spef $spef
} else {
  load_design 1_synth.odb 1_synth.sdc
  set stage synth
}
set top $::env(DESIGN_NAME)

# cells and area, without fill, tap and decap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set unit_cells [dict create]
set unit_area [dict create]
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  }
  if { [$master isFiller] || [string match -nocase *TAPCELL* [$master getName]] ||
       [string match -nocase DECAP* [$master getName]] } {
    continue
  }
  set inst_area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  incr cells
  set area [expr { $area + $inst_area }]

  # units by instance path, cph_code apart from the rest of cph_corr
  set name [$inst getName]
  set unit other
  if { [regexp {u_code[./]} $name] } {
    set unit cph_code
  } elseif { [regexp {^(u_fe|u_corr|u_meas|u_host|g_loops[./]u_loop|g_acq[./]u_acq)[./]} $name -> path] } {
    set unit cph_[lindex [split [string map {/ .} $path] .] end]
    set unit [string map {cph_u_ cph_} $unit]
  } elseif { $top == "cph_aj_top" && [regexp {^u_(in|blank|notch|quant|regs)[./]} $name -> part] } {
    set unit cph_aj_$part
  }
  dict incr unit_cells $unit
  if { ![dict exists $unit_area $unit] } {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr { [dict get $unit_area $unit] + $inst_area }]
}
if { $cells == 0 } {
  fail "no cells in the design"
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
if { $core_area <= 0 } {
  set utilization n/a
} else {
  set utilization [format %.1f%% [expr { 100.0 * $area / $core_area }]]
}
puts [format "%s %s: %d cells, area %.0f um^2, utilization %s" $stage $top $cells $area $utilization]
foreach unit [lsort [dict keys $unit_cells]] {
  if { [dict size $unit_cells] == 1 } {
    break
  }
  puts [format "%s %s unit %s: %d cells, area %.0f um^2" $stage $top $unit \
    [dict get $unit_cells $unit] [dict get $unit_area $unit]]
}

# Before placement the reset tree is unbuffered, so the asynchronous reset and set pins of the
# flops are left out there (all_registers -data_pins returns them with the data pins), and so
# are the paths from the reset synchronizer. Every macro input pin stays an endpoint.
if { $stage == "synth" } {
  set ends [all_outputs]
  set macro_ends {}
  set async_ports [dict create]
  foreach pin [all_registers -data_pins] {
    set port [get_property [$pin instance] ref_name]/[get_property $pin lib_pin_name]
    if { ![dict exists $async_ports $port] } {
      set async 0
      foreach edge [get_timing_edges -to $pin] {
        if { [$edge role] in {recovery removal} } {
          set async 1
        }
      }
      dict set async_ports $port $async
    }
    if { [dict get $async_ports $port] } {
      continue
    }
    lappend ends $pin
    if { [get_property [$pin instance] is_memory] } {
      lappend macro_ends $pin
    }
  }
  puts [format "synth %s: %d endpoints, %d of them macro input pins of %d macros" $top \
    [llength $ends] [llength $macro_ends] $macros]
  if { $macros > 0 && [llength $macro_ends] == 0 } {
    fail "no macro input pin among the timing endpoints"
  }
  set starts [all_inputs]
  foreach reg [all_registers] {
    if { ![string match u_rst_sync* [get_full_name $reg]] } {
      lappend starts $reg
    }
  }

  # the worst setup slack from the data pins at each corner, and at the macro pins alone
  proc report_setup { label starts ends macro_ends } {
    foreach corner $::env(CORNERS) {
      set paths [find_timing_paths -path_delay max -from $starts -to $ends -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        fail "no timed path at corner $corner$label"
      }
      # read the slack before report_checks, which invalidates the path objects
      set slack [sta::format_time [[lindex $paths 0] slack] 1]
      report_checks -path_delay max -from $starts -to $ends -corner $corner
      set macro_slack ""
      if { [llength $macro_ends] > 0 } {
        set paths [find_timing_paths -path_delay max -from $starts -to $macro_ends -corner $corner \
          -group_path_count 1 -sort_by_slack]
        if { [llength $paths] == 0 } {
          fail "no timed path into a macro at corner $corner$label"
        }
        set macro_slack ", at macro pins [sta::format_time [[lindex $paths 0] slack] 1] ps"
      }
      puts "synth $::env(DESIGN_NAME) $corner$label: worst setup slack $slack ps$macro_slack"
    }
  }

  report_setup "" $starts $ends $macro_ends

  # A wide enable net on a small gate shows a delay that placement repairs, so the figure
  # after repair_design (resizing and buffering, no wire load yet) judges the logic depth.
  repair_design
  report_setup " after repair_design" $starts $ends $macro_ends
  exit 0
}

# routed and unrouted signal nets
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}

# router DRC count from the detailed route metrics
set metrics $::env(LOG_DIR)/5_2_route.json
if { ![file exists $metrics] } {
  fail "detailed route metrics $metrics missing"
}
set handle [open $metrics]
set text [read $handle]
close $handle
if { ![regexp {"detailedroute__route__drc_errors"\s*:\s*(\d+)} $text -> drc] } {
  fail "no DRC count in $metrics"
}

set pass [expr { $unrouted == 0 && $drc == 0 }]
puts "route $top: $routed nets routed, $unrouted unrouted, $drc DRC violations"

foreach corner $::env(CORNERS) {
  set figures {}
  foreach check {max min} {
    set wns [sta::worst_slack -$check -corner $corner]
    set tns [sta::total_negative_slack -$check -corner $corner]
    if { ![string is double -strict $wns] || ![string is double -strict $tns] } {
      fail "no $check slack at corner $corner"
    }
    if { $wns < 0 } {
      set pass 0
    }
    lappend figures [format %.1f $wns] [format %.1f $tns]
    report_checks -path_delay $check -corner $corner
  }
  puts [format "route %s %s: setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps" $top $corner \
    {*}$figures]
}

if { !$pass } {
  puts "route $top: FAILED"
  exit 1
}
puts "route $top: passed"
