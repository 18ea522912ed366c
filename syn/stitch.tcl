# ============================================================================
# stitch.tcl : top-level netlist over the unit netlists
# ============================================================================

# The units are synthesized one by one, so ids_top is elaborated here with
# every unit turned into a blackbox named as its own netlist. Slang cannot
# blackbox a module with interface ports, so this is done after elaboration,
# when the interfaces have become plain ports.

set top ids_top

foreach lib $::env(LIB_FILES) {
  yosys read_liberty -lib $lib
}
yosys read_slang --keep-hierarchy --top $top -G SMALL=$::env(SMALL) \
  -D IDS_ASAP7_MACROS -f $::env(RTL_F)
yosys hierarchy -top $top

# Units as blackboxes
set units {}
foreach module [yosys tee -q -s result.string select -list-mod A:*] {
  if {[regexp "^(ids_\[a-z0-9_\]+)\\\$$top\\.(u_\[a-z0-9_\]+)\$" $module -> unit cell]} {
    yosys rename $module $unit
    yosys chtype -set $unit $top/$cell
    yosys blackbox $unit
    lappend units $unit
  }
}
yosys hierarchy -top $top
yosys opt_clean -purge

# Glue logic, if any
set libs {}
foreach lib $::env(LIB_FILES) {
  lappend libs -liberty $lib
}
yosys synth -top $top
yosys dfflibmap {*}$libs
yosys abc {*}$libs
yosys opt_clean -purge
yosys check -assert -mapped

yosys write_verilog -noattr -noexpr $::env(OUT)
set fh [open $::env(OUT).units w]
puts $fh [join [lsort $units] "\n"]
close $fh
