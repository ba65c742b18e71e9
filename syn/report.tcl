source $::env(SCRIPTS_DIR)/load.tcl

if { [file exists $::env(RESULTS_DIR)/6_final.odb] } {
  load_design 6_final.odb 6_final.sdc
  set stage route
} else {
  load_design 1_synth.odb 1_synth.sdc
  set stage synth
}

set block [ord::get_db_block]
set cells [llength [$block getInsts]]
set area [sta::format_area [rsz::design_area] 0]

# Before placement the reset tree is unbuffered, so only flop D pins and
# outputs are timed there. all_registers -data_pins also returns the
# asynchronous reset pins.
if { $stage == "route" } {
  set ends [concat [all_registers -data_pins] [all_outputs]]
} else {
  set ends [all_outputs]
  foreach pin [all_registers -data_pins] {
    if { [string match */D [get_full_name $pin]] } {
      lappend ends $pin
    }
  }
}

# The released reset fans out to every flop and is buffered only at placement, so paths that
# start at the reset synchronizer are left out before placement.
set starts [all_inputs]
foreach reg [all_registers] {
  if { $stage == "route" || ![string match u_rst_sync* [get_full_name $reg]] } {
    lappend starts $reg
  }
}

foreach name $::env(CORNERS) {
  set paths [find_timing_paths -path_delay max -from $starts -to $ends -corner $name -group_path_count 1]
  set slack [sta::format_time [[lindex $paths 0] slack] 1]
  report_checks -path_delay max -from $starts -to $ends -corner $name
  if { $stage == "route" } {
    set hold_paths [find_timing_paths -path_delay min -corner $name -group_path_count 1]
    set hold [sta::format_time [[lindex $hold_paths 0] slack] 1]
    puts "$stage $::env(DESIGN_NAME) $name: worst setup slack $slack ps, worst hold slack $hold ps"
  } else {
    puts "$stage $::env(DESIGN_NAME) $name: worst setup slack $slack ps"
  }
}

# Before placement the netlist has no buffer trees, so a wide enable net on a small gate shows a
# delay that placement repairs. The figure after repair_design (resizing and buffering, no wire
# load yet) is the one that judges the logic depth.
if { $stage == "synth" } {
  repair_design
  foreach name $::env(CORNERS) {
    set paths [find_timing_paths -path_delay max -from $starts -to $ends -corner $name -group_path_count 1]
    set slack [sta::format_time [[lindex $paths 0] slack] 1]
    report_checks -path_delay max -from $starts -to $ends -corner $name
    puts "$stage $::env(DESIGN_NAME) $name after repair_design: worst setup slack $slack ps"
  }
}
puts "$stage $::env(DESIGN_NAME): $cells cells, area $area um^2"
