# ============================================================================
# sta.tcl : OpenSTA timing and cell figures of one netlist
# ============================================================================

set report_dir $::env(REPORT_DIR)

suppress_msg 1212
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)

# A placed netlist comes with its parasitics and a built clock tree, and its
# resets are buffered and timed. Before placement the SDC cuts the reset paths.
set placed [info exists ::env(SPEF)]
set ::ids_unplaced [expr {!$placed}]
read_sdc $::env(SDC_FILE)
if {$placed} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
}

# Cells by type
set counts [dict create]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  dict incr counts [get_property $cell ref_name]
}
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set blackboxes {}
set fh [open $report_dir/macros.txt w]
foreach {ref count} $counts {
  set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
  if {$lib_cell eq ""} {
    lappend blackboxes $ref
    continue
  }
  set area [get_property $lib_cell area]
  if {[string match fake* $ref]} {
    incr macros $count
    set macro_area [expr {$macro_area + $count * $area}]
    puts $fh "$ref $count"
  } else {
    incr cells $count
    set cell_area [expr {$cell_area + $count * $area}]
  }
}
close $fh
set flops 0
foreach cell [all_registers -cells] {
  if {![string match fake* [get_property $cell ref_name]]} {
    incr flops
  }
}

# Summary figures
set fh [open $report_dir/figures.txt w]
puts $fh "cells $cells"
puts $fh "flops $flops"
puts $fh [format "cell_area %.1f" $cell_area]
puts $fh "macros $macros"
puts $fh [format "macro_area %.1f" $macro_area]
puts $fh [format "wns %.1f" [worst_slack -max]]
puts $fh [format "tns %.1f" [total_negative_slack -max]]
puts $fh "violations [sta::endpoint_violation_count max]"
puts $fh [format "hold_wns %.1f" [worst_slack -min]]
puts $fh [format "hold_tns %.1f" [total_negative_slack -min]]
puts $fh "hold_violations [sta::endpoint_violation_count min]"
puts $fh "blackboxes [llength $blackboxes] [join [lsort $blackboxes] ,]"
# The register clock pin that the port delays count from (constraints.sdc)
set io_reference none
if {[info exists ::ids_io_pin] && $::ids_io_pin ne ""} {
  set io_reference [get_full_name $::ids_io_pin]
}
puts $fh "io_reference $io_reference"

# Reset paths, cut before placement
set reset_ports {}
foreach port [all_inputs] {
  if {[get_full_name $port] in {rst_n core_rst_n}} {
    lappend reset_ports $port
  }
}
# A reset port without a timed path is written as such, and the layout summary
# fails on it.
foreach {key delay} {reset_wns max reset_hold_wns min} {
  set slack none
  if {$reset_ports ne ""} {
    set slack untimed
    set path [lindex [find_timing_paths -from $reset_ports -path_delay $delay] 0]
    if {$path ne ""} {
      set slack [format %.1f [get_property $path slack]]
    }
  }
  puts $fh "$key $slack"
}
close $fh

# Worst paths
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary > $report_dir/paths.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/paths_full.txt
if {$placed} {
  report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
    -format summary > $report_dir/paths_hold.txt
  report_clock_latency > $report_dir/clock_latency.txt
}
if {$placed && $reset_ports ne ""} {
  report_checks -path_delay max -from $reset_ports -fields {fanout cap slew} \
    -digits 1 > $report_dir/paths_reset.txt
}
