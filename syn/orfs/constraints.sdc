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
# Reference of the port delays
# ----------------------------------------------------------------------------
# A port delay is the time outside the block from or to the registers of the
# neighbouring block. The clock tree of the whole design clocks those
# registers together with this block's registers, whose clock arrives after
# this block's own tree, so the port delays count from the clock at a register
# of the block (-reference_pin), not from the clock at the clk port. Before the
# clock tree is built, and in every run of make synth, that clock is ideal and
# arrives with the clock at the port, so the delays mean what they always did.
# After the clock tree, at each corner, they move with the block's insertion
# delay. Measured from the port, an input that feeds a register directly would
# fail hold by that whole delay, and the hold repair would pad every such path
# by the tree that the neighbouring block has as well.
#
# The reference is the clock pin of the first flip-flop by name, which keeps
# its name through the flow. A RAM macro is never the reference, so that it is
# a register of the standard-cell tree. A block without flip-flops has no
# register to refer to and keeps the delays at the port; its port-to-port
# paths do not depend on the reference.
proc ids_reference_pin {} {
  set best_pin  ""
  set best_name ""
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match fake* [get_property $cell ref_name]]} {
      continue
    }
    set name [get_full_name $pin]
    if {$best_name eq "" || [string compare $name $best_name] < 0} {
      set best_pin  $pin
      set best_name $name
    }
  }
  return $best_pin
}
set ids_io_reference {}
set ids_io_pin [ids_reference_pin]
if {$ids_io_pin ne ""} {
  set ids_io_reference [list -reference_pin $ids_io_pin]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock core_clock {*}$ids_io_reference $data_inputs
set_input_delay  -min $io_min -clock core_clock {*}$ids_io_reference $data_inputs
set_output_delay -max $io_max -clock core_clock {*}$ids_io_reference [all_outputs]
set_output_delay -min $io_min -clock core_clock {*}$ids_io_reference [all_outputs]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
# Each input is driven by the flow's smallest buffer and each output drives
# the load that the flow's synthesis step assumes (3.9 fF), so that port
# transitions and output loads are timed in every run.
set io_driver BUFx2_ASAP7_75t_R
set io_load   3.898

set_driving_cell -lib_cell $io_driver -pin Y $data_inputs
set_load $io_load [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The synchronous resets (rst_n at every block, core_rst_n from the command
# unit to the core) are single nets of several thousand loads that are only
# buffered during placement. The pre-placement timing of make synth sets
# ids_unplaced and cuts their paths, so that it covers data pins only. Layout
# runs leave the variable unset and time the resets like any other input,
# against the same reference.
if {[info exists ::ids_unplaced] && $::ids_unplaced} {
  set_false_path -from [get_ports -quiet rst_n]
  set_false_path -to [get_ports -quiet core_rst_n]
  set_false_path -through [get_nets -quiet core_rst_n]
}
