# ============================================================================
# constraints.sdc : 333 MHz core clock, port delays, ASAP7 units (ps)
# ============================================================================

set clk_period 3000
set io_max     600
set io_min     50

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]


set_input_delay  -max $io_max -clock core_clock [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
