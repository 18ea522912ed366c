# ============================================================================
# pnr_elab.tcl : block source with its large children as blackboxes
# ============================================================================

# Slang cannot blackbox a child with interface ports, and the layout flow
# cannot place a blackbox, so the block is elaborated here first. Every
# instance of a module named in BLACKBOXES is removed, and the nets that
# connected it become ports of the block, which carry the same port delays as
# the others. The rest of the block is flattened and written out for the
# layout flow to read.

set top $::env(TOP)

foreach lib $::env(LIB_FILES) {
  yosys read_liberty -lib $lib
}
set params {}
foreach {name value} $::env(PARAMS) {
  lappend params -G $name=$value
}
yosys read_slang --keep-hierarchy --top $top {*}$params -D IDS_ASAP7_MACROS \
  -D SYNTHESIS --ignore-assertions --compat=vcs --allow-toplevel-iface-ports \
  {*}$::env(FILES)
yosys hierarchy -top $top

# Children to remove
set children {}
foreach module [yosys tee -q -s result.string select -list-mod A:*] {
  if {[regexp "^(ids_\[a-z0-9_\]+)\\\$$top\\." $module -> base]
      && [lsearch -exact $::env(BLACKBOXES) $base] >= 0} {
    yosys blackbox $module
    lappend children $module
  }
}
if {[llength $children] == 0 && [llength $::env(BLACKBOXES)] > 0} {
  error "pnr_elab: no child of $top matches $::env(BLACKBOXES)"
}

# Own logic, with the children's nets as ports
yosys hierarchy -top $top
yosys proc
yosys flatten
set own_ports [yosys tee -q -s result.string select -list $top/x:*]
set cells {}
foreach module $children {
  lappend cells $top/t:$module
}
yosys expose -evert {*}$cells

# Clock and reset of a removed child are timed in its own block
yosys delete -port $top/w:*.clk $top/w:*.rst_n

# Nets named in CUTS become inputs, and the logic that drove them is dropped
foreach net [expr {[info exists ::env(CUTS)] ? $::env(CUTS) : {}}] {
  if {[llength [yosys tee -q -s result.string select -list $top/w:$net]] != 1} {
    error "pnr_elab: no single net $net in $top"
  }
  yosys expose -input $top/w:$net
}
yosys hierarchy -top $top

# A removed child's input that comes straight from a block input is no path
# of this block, so its new output port is dropped.
yosys opt_clean
set inputs [yosys tee -q -s result.string select -list $top/i:*]
set outputs [yosys tee -q -s result.string select -list $top/o:*]
yosys write_rtlil $::env(OUT).il
set fh [open $::env(OUT).il r]
set feed {}
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*connect \\(\S+) \\(\S+)$} $line -> sink source]
      && [lsearch -exact $outputs $top/$sink] >= 0
      && [lsearch -exact $own_ports $top/$sink] < 0
      && [lsearch -exact $inputs $top/$source] >= 0} {
    lappend feed $top/w:$sink
  }
}
close $fh
file delete $::env(OUT).il
if {[llength $feed] > 0} {
  yosys delete -port {*}$feed
}
yosys opt_clean -purge

# Cells that Verilog has no expression for
yosys bwmuxmap
yosys bmuxmap
yosys demuxmap
yosys delete t:\$scopeinfo
yosys opt_clean -purge
yosys write_verilog -noattr $::env(OUT)
