# ============================================================================
# elab.tcl : Yosys elaboration checks of the whole design
# ============================================================================

set small $::env(SMALL)
set rtl_f $::env(RTL_F)

yosys read_slang --top ids_top -G SMALL=$small -f $rtl_f
yosys hierarchy -check -top ids_top
yosys proc

# Undriven nets: read_slang ties an undriven variable to x through a buffer
# cell, so a $buf whose input is all x and whose output is a named net marks
# one. Other x constants (unreachable function returns) are left alone.
set il_file $::env(ELAB_DIR)/ids_top_$small.il
yosys write_rtlil $il_file
set fh [open $il_file r]
set undriven 0
set in_buf 0
set buf_all_x 0
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
    set buf_all_x 0
  } elseif {$in_buf && [regexp {^\s*connect \\A [0-9]+'x+$} $line]} {
    set buf_all_x 1
  } elseif {$in_buf && [regexp {^\s*connect \\Y (\\\S+)} $line -> net]} {
    if {$buf_all_x} {
      incr undriven
      if {$undriven <= 40} { puts "elab: undriven: $net" }
    }
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  }
}
close $fh
if {$undriven > 0} {
  error "elab: $undriven undriven nets"
}

# Latches. select -assert-none stops the run and lists the cells.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Combinational loops, undriven and multiply driven nets. check follows
# loops bit by bit, so a word-wide cell that only passes some bits back is
# not counted as a loop.
yosys check -assert
yosys stat
