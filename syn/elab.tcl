# ============================================================================
# elab.tcl : Yosys elaboration checks of the whole design
# ============================================================================

set small $::env(SMALL)
set rtl_f $::env(RTL_F)

yosys read_slang --top ids_top -G SMALL=$small -f $rtl_f
yosys hierarchy -check -top ids_top
yosys proc

# Undriven nets: read_slang ties every undriven variable to x, so any x
# constant left after proc is an undriven net (the RTL assigns no x).
set il_file $::env(ELAB_DIR)/ids_top_$small.il
yosys write_rtlil $il_file
set fh [open $il_file r]
set undriven 0
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*connect \\?(\S+) .*[0-9]+'[01]*x} $line -> port]} {
    incr undriven
    gets $fh next_line
    if {$undriven <= 40} { puts "elab: undriven: [string trim $next_line]" }
  }
}
close $fh
if {$undriven > 0} {
  error "elab: $undriven undriven connections"
}
yosys flatten
yosys opt_clean

# Latches
yosys select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr
set latch_count [llength [yosys select -list @latches]]
if {$latch_count > 0} {
  yosys select -list @latches
  error "elab: $latch_count latch cells inferred"
}

# Loops, undriven and multiply driven nets
yosys check -assert -noinit
yosys scc -select
set loop_count [llength [yosys select -list %]]
if {$loop_count > 0} {
  error "elab: combinational loop through $loop_count cells"
}
yosys stat
