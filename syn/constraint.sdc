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
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock $clk_name -reference_pin $reference $inputs
set_input_delay -min $io_min -clock $clk_name -reference_pin $reference $inputs
set_output_delay -max $io_max -clock $clk_name -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock $clk_name -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# asynchronous inputs
# At the top rst_ni only reaches cph_rst_sync, and time_mark_i only ever reaches
# cph_sync, so neither has a timed path into the core. The synchronizers resolve
# them. A unit laid out alone gets the synchronized reset on its rst_ni, which
# is timed like any other input.
if { [llength [get_cells -quiet u_rst_sync]] > 0 } {
  set_false_path -from [get_ports rst_ni]
}
if { [llength [get_ports -quiet time_mark_i]] > 0 } {
  set_false_path -from [get_ports time_mark_i]
}
