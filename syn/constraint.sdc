set clk_name core_clock
set clk_port_name clk_i
set clk_period 2777

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# port budgets
# The neighbouring logic gets 30 percent of the period on each side. The
# minimum delays leave a hold margin of 2 percent of the period.
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.02}]

# The delays count from the clock at one of the unit's own registers, because the
# neighbour hangs on the same tree. Counted from the clock port, every input would
# carry the whole insertion delay (about 390 ps in cph_corr) as a hold violation.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_name $port] != "time_mark_i" } {
    lappend inputs $port
  }
}
set_input_delay -max $io_max -clock $clk_name -reference_pin $reference $inputs
set_input_delay -min $io_min -clock $clk_name -reference_pin $reference $inputs

# Inputs that the block takes from its own ports are timed at the top from the top's reference
# register, which the balanced tree places up to about 100 ps ahead of the capturing unit's
# registers at the slow corner. A unit laid out alone therefore repairs the hold of those inputs
# against a minimum delay that is earlier by CPH_PORT_HOLD_MARGIN (config_pnr.mk names them).
if { [info exists ::env(CPH_PORT_INPUTS)] && [llength $::env(CPH_PORT_INPUTS)] > 0 } {
  set port_inputs {}
  foreach name $::env(CPH_PORT_INPUTS) {
    set found 0
    foreach port $inputs {
      regsub {\[\d+\]$} [get_name $port] {} base
      if { $base == $name } {
        lappend port_inputs $port
        set found 1
      }
    }
    if { !$found } {
      error "port input $name not found"
    }
  }
  set_input_delay -min [expr {$io_min - $::env(CPH_PORT_HOLD_MARGIN)}] -clock $clk_name \
    -reference_pin $reference $port_inputs
}
set_output_delay -max $io_max -clock $clk_name -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock $clk_name -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# asynchronous inputs
# At the top rst_ni only reaches the flops of cph_rst_sync (flattened or not), which resolve
# its release. A unit laid out alone gets the synchronized reset on its rst_ni, which is timed
# like any other input.
if { [llength [get_cells -quiet u_rst_sync*]] > 0 } {
  set_false_path -from [get_ports rst_ni]
}

# time_mark_i only reaches the first flop of its synchronizer, and the edge cycle is counted
# from that flop, so the delay from the pin to it is bounded by the port budgets. The input
# has no clock, so the bounds leave out the clock latency.
if { [llength [get_ports -quiet time_mark_i]] > 0 } {
  set_max_delay -ignore_clock_latency -from [get_ports time_mark_i] $io_max
  set_min_delay -ignore_clock_latency -from [get_ports time_mark_i] $io_min
}
