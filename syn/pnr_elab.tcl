# ============================================================================
# pnr_elab.tcl : block source with its large children as blackboxes
# ============================================================================

# Slang cannot blackbox a child with interface ports, and the layout flow
# cannot place a blackbox, so the block is elaborated here first. Every
# instance of a module named in BLACKBOXES is removed, and the nets that
# connected it become ports of the block, which carry the same port delays as
# the others. The rest of the block is flattened and written out for the
# layout flow to read. A block below the unit (INST) is elaborated within its
# unit, so that it gets the parameters of that instance, and is renamed to
# DESIGN.

set unit $::env(TOP)
set top $::env(DESIGN)

# Ports given as a list, through a file, because a pattern per port is slow
proc delete_ports {ports} {
  if {[llength $ports] == 0} {
    return
  }
  set fh [open $::env(OUT).sel w]
  puts $fh [join $ports "\n"]
  close $fh
  yosys select -read $::env(OUT).sel
  yosys delete -port
  yosys select -clear
  file delete $::env(OUT).sel
}

foreach lib $::env(LIB_FILES) {
  yosys read_liberty -lib $lib
}
set params {}
foreach {name value} $::env(PARAMS) {
  lappend params -G $name=$value
}
yosys read_slang --keep-hierarchy --top $unit {*}$params -D IDS_ASAP7_MACROS \
  -D SYNTHESIS --ignore-assertions --compat=vcs --allow-toplevel-iface-ports \
  {*}$::env(FILES)
yosys hierarchy -top $unit

# Instance as top
set inst $unit
if {$::env(INST) ne ""} {
  set inst ""
  foreach module [yosys tee -q -s result.string select -list-mod A:*] {
    if {[string match "*\$$unit.$::env(INST)" $module]} {
      set inst $module
    }
  }
  if {$inst eq ""} {
    error "pnr_elab: no instance $::env(INST) in $unit"
  }
}
yosys hierarchy -top $inst
if {$inst ne $top} {
  yosys rename $inst $top
}

# Children to remove
set children {}
foreach module [yosys tee -q -s result.string select -list-mod A:*] {
  if {[regexp "^(ids_\[a-z0-9_\]+)\\\$$unit\\." $module -> base]
      && [lsearch -exact $::env(BLACKBOXES) $base] >= 0} {
    yosys blackbox $module
    lappend children $module
  }
}
if {[llength $children] == 0 && [llength $::env(BLACKBOXES)] > 0} {
  error "pnr_elab: no child of $top matches $::env(BLACKBOXES)"
}

# Own logic, with the children's nets as ports. Macros stay even where a cut
# leaves their read data unused, so that the paths into them are kept.
yosys hierarchy -top $top
yosys proc
yosys flatten
yosys setattr -set keep 1 $top/t:fake*
set own_ports [yosys tee -q -s result.string select -list $top/x:*]
set cells {}
foreach module $children {
  lappend cells $top/t:$module
}
# expose with no selection would take every wire of the design
if {[llength $cells] > 0} {
  yosys expose -evert {*}$cells
}

# Clock and reset of a removed child are timed in its own block
yosys delete -port $top/w:*.clk $top/w:*.rst_n

# A cut names nets or ports. An internal net becomes an input and the logic
# that drove it is dropped. An output port is dropped with the logic that
# only it uses.
foreach cut [expr {[info exists ::env(CUTS)] ? $::env(CUTS) : {}}] {
  set ports [yosys tee -q -s result.string select -list $top/o:$cut]
  if {[llength $ports] > 0} {
    yosys delete -port $top/o:$cut
  } elseif {[llength [yosys tee -q -s result.string select -list $top/w:$cut]] == 1} {
    yosys expose -input $top/w:$cut
  } else {
    error "pnr_elab: cut $cut matches no output and no single net of $top"
  }
}
yosys hierarchy -top $top

# A removed child's input that comes straight from a block input is no path
# of this block, so its new output port is dropped.
yosys opt_clean
set inputs [dict create]
foreach port [yosys tee -q -s result.string select -list $top/i:*] {
  dict set inputs $port 1
}
set outputs [dict create]
foreach port [yosys tee -q -s result.string select -list $top/o:*] {
  dict set outputs $port 1
}
yosys write_rtlil $::env(OUT).il
set fh [open $::env(OUT).il r]
set feed {}
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*connect \\(\S+) \\(\S+)$} $line -> sink source]
      && [dict exists $outputs $top/$sink]
      && [lsearch -exact $own_ports $top/$sink] < 0
      && [dict exists $inputs $top/$source]} {
    lappend feed $top/$sink
  }
}
close $fh
file delete $::env(OUT).il
delete_ports $feed
yosys opt_clean -purge

# Every port bit takes a pin position on the die edge, so input bits that
# drive nothing in the block are dropped.
yosys splitnets -ports
yosys insbuf
set used [dict create]
foreach port [yosys tee -q -s result.string select -list \
                $top/i:* %co1 $top/c:* %i %ci1 $top/i:* %i] {
  dict set used $port 1
}
set unused {}
foreach port [yosys tee -q -s result.string select -list $top/i:*] {
  if {![dict exists $used $port] && $port ne "$top/clk"} {
    lappend unused $port
  }
}
delete_ports $unused
yosys opt_clean -purge

# Cells that Verilog has no expression for
yosys bwmuxmap
yosys bmuxmap
yosys demuxmap
yosys delete t:\$scopeinfo
yosys opt_clean -purge
yosys write_verilog -noattr $::env(OUT)
