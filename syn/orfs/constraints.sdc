# ============================================================================
# constraints.sdc : 333 MHz core clock and port delays on ASAP7
# ============================================================================

# ASAP7 time unit is the picosecond.
set clk_period 3000
set io_max     600
set io_min     50

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock core_clock $data_inputs
set_input_delay  -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The synchronous resets (rst_n at every block, core_rst_n from the command
# unit to the core) are single nets of several thousand loads that are only
# buffered during placement. The pre-placement timing of make synth sets
# ids_unplaced and cuts their paths, so that it covers data pins only. Layout
# runs leave the variable unset and time the resets like any other input.
if {[info exists ::ids_unplaced] && $::ids_unplaced} {
  set_false_path -from [get_ports -quiet rst_n]
  set_false_path -to [get_ports -quiet core_rst_n]
  set_false_path -through [get_nets -quiet core_rst_n]
}
