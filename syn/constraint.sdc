# ============================================================================
# constraint.sdc: timing constraints of the block and its units
# ============================================================================

# ASAP7 libraries use picoseconds
set clk_period 3000

# ============================================================================
# Clock
# ============================================================================
create_clock -name clk -period $clk_period [get_ports clk]

# ============================================================================
# Data ports
# ============================================================================
# Every data port connects to a register on clk outside the design. The
# maximum of 600 ps, a fifth of the period, is left to that register and the
# wire to it, and the minimum of 50 ps stands for the shortest external path,
# so hold is also checked at the ports.
set io_delay_max 600
set io_delay_min 50

# A unit laid out alone takes its inputs from registers of the neighbouring
# units, which sit on the same clock tree as its own registers. Where the
# unit's tree is deep, the launch of those registers is delayed by about its
# insertion delay, so SAL_LAUNCH_LATENCY adds that much to the minimum input
# delay. Without it the context's input registers and RAM data pins miss hold
# by up to 357 ps, which a neighbour on the same tree would not cause.
if { [info exists ::env(SAL_LAUNCH_LATENCY)] } {
  set io_delay_min_in [expr {$io_delay_min + $::env(SAL_LAUNCH_LATENCY)}]
} else {
  set io_delay_min_in $io_delay_min
}

# At the top, rst_n is asynchronous and enters through the reset
# synchronizer. A unit takes its rst_n from the synchronizer's flop, so there
# it is timed like any other input.
set reset_sync_cells [get_cells -quiet u_reset_sync.*]

if { [llength $reset_sync_cells] > 0 } {
  set data_inputs [get_ports -filter "direction == input && name != clk && name != rst_n" *]
} else {
  set data_inputs [get_ports -filter "direction == input && name != clk" *]
}
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min $io_delay_min_in $data_inputs
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min $io_delay_min $data_outputs

# ============================================================================
# Exceptions
# ============================================================================
if { [llength $reset_sync_cells] > 0 } {
  set_false_path -from [get_ports rst_n] -to $reset_sync_cells
}
