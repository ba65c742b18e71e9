proc fail { message } {
  puts "sta-top $::env(DESIGN_NAME): $message"
  exit 1
}

# run a command and fail on an error or on a message that matches the pattern
proc checked { pattern args } {
  sta::redirect_string_begin
  set failed [catch { {*}$args } error]
  set messages [sta::redirect_string_end]
  puts -nonewline $messages
  if { $failed } {
    fail $error
  }
  if { [regexp $pattern $messages match] } {
    fail $match
  }
}

set corner $::env(CPH_STA_CORNER)
set top $::env(DESIGN_NAME)
set stage $::env(CPH_STA_STAGE)
set units $::env(SYNTH_BLACKBOXES)
set results [file dirname [file dirname $::env(RESULTS_DIR)]]
set variant [file tail $::env(RESULTS_DIR)]

foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}

# unit netlists from their own layouts (or synthesis), top logic with the units as black boxes
set spefs [dict create]
foreach unit $units {
  set dir $results/pnr_$unit/$variant
  set netlist $dir/[expr { $stage == "route" ? "6_final.v" : "1_2_yosys.v" }]
  if { ![file exists $netlist] } {
    fail "netlist $netlist of $unit missing"
  }
  read_verilog $netlist
  if { $stage == "route" } {
    if { ![file exists $dir/6_final.spef] } {
      fail "parasitics $dir/6_final.spef of $unit missing"
    }
    dict set spefs $unit $dir/6_final.spef
  }
}
set glue $::env(RESULTS_DIR)/1_2_yosys.v
if { ![file exists $glue] } {
  fail "top netlist $glue missing"
}

# the netlist reader takes no parameter values, which the black boxes carry
set handle [open $glue]
set text [read $handle]
close $handle
set boxes [regsub -all {#\(\n(\s+\.\w+\([^()]*\),?\n)+\s+\) } $text {} text]
if { $boxes != [llength $units] } {
  fail "[llength $units] units expected in $glue, $boxes found"
}
set handle [open $::env(RESULTS_DIR)/cph_top_glue.v w]
puts -nonewline $handle $text
close $handle
read_verilog $::env(RESULTS_DIR)/cph_top_glue.v

# a missing module or a port that does not match its connection means a unit laid out at
# other parameters
checked {module \S+ not found|instance \S+\s+port \S+ size \d+ does not match net size \d+} \
  link_design $top

# unit instances
set instances [dict create]
foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  if { $unit in $units } {
    if { [dict exists $instances $unit] } {
      fail "$unit placed twice"
    }
    dict set instances $unit $cell
  }
}
foreach unit $units {
  if { ![dict exists $instances $unit] } {
    fail "no instance of $unit"
  }
}

# the unit that holds a pin, or top
proc owner { instances pin } {
  dict for {unit cell} $instances {
    if { [string first [get_full_name $cell]/ [get_full_name $pin]] == 0 } {
      return $unit
    }
  }
  return top
}

read_sdc $::env(SDC_FILE)

# Each unit's clock tree was built alone. A top-level tree is assumed to balance the units, so the
# wire from clk_i into each unit is given the largest unit insertion delay less the unit's own, a
# unit's insertion delay being its latest clock arrival at a register or macro. The top's own flops
# count as a unit without a tree. Between the units only the driving unit's part of a net carries
# parasitics, so the wires at the top and the input wires of the receiving unit have none.
if { $stage == "route" } {
  dict for {unit spef} $spefs {
    checked {(net|instance|pin) \S+ not found} \
      read_spef -path [get_full_name [dict get $instances $unit]] $spef
  }
  set_propagated_clock [all_clocks]

  # clock arrivals of each unit as laid out
  report_wns > /dev/null

  set insertion [dict create top 0.0]
  foreach pin [all_registers -clock_pins] {
    set owner [owner $instances $pin]
    set path [sta::vertex_worst_arrival_path_rf [lindex [$pin vertices] 0] rise max]
    set arrival [sta::format_time [$path arrival] 3]
    if { ![dict exists $insertion $owner] || $arrival > [dict get $insertion $owner] } {
      dict set insertion $owner $arrival
    }
  }
  set latest [tcl::mathfunc::max {*}[dict values $insertion]]
  dict for {owner delay} $insertion {
    puts [format "sta-top %s %s: clock insertion of %s %.1f ps" $top $corner $owner $delay]
  }

  # balancing delays on the clock wires into the units
  set clock_port [get_ports clk_i]
  foreach pin [sta::net_load_pins [get_nets clk_i]] {
    set owner [owner $instances $pin]
    if { ![dict exists $insertion $owner] } {
      fail "clock pin [get_full_name $pin] of $owner reaches no register"
    }
    set_assigned_delay -net -from $clock_port -to $pin [expr { $latest - [dict get $insertion $owner] }]
  }
}

# paths that leave a unit for a register, for the worst path across units
set crossings {}
dict for {unit cell} $instances {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    lappend crossings $pin
  }
}
set registers [all_registers -data_pins]

set pass 1
set figures {}
foreach check {max min} {
  set wns [sta::worst_slack -$check]
  if { ![string is double -strict $wns] } {
    fail "no $check slack"
  }
  set paths [find_timing_paths -path_delay $check -through $crossings -to $registers \
    -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    fail "no $check path across units"
  }
  set across [sta::format_time [[lindex $paths 0] slack] 1]
  if { $wns < 0 } {
    set pass 0
  }
  report_checks -path_delay $check
  report_checks -path_delay $check -through $crossings -to $registers
  lappend figures [format %.1f $wns] $across
}
puts [format "sta-top %s %s: setup WNS %s ps (across units %s ps), hold WNS %s ps (across units %s ps)" \
  $top $corner {*}$figures]

if { !$pass } {
  puts "sta-top $top $corner: FAILED"
  exit 1
}
puts "sta-top $top $corner: passed"
