# -----------------------------------------------------------------------------
# synth.tcl : Yosys synthesis of one top onto ASAP7
# -----------------------------------------------------------------------------
yosys -import

set root   $::env(GDB_ROOT)
set top    $::env(SYNTH_TOP)
set out    $::env(SYNTH_OUT)
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  lappend cell_libs $libdir/asap7sc7p5t_$group
}
set seq_lib [lindex $cell_libs end]

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

# Cells and memory macros are black boxes
set macro_libs [glob $libdir/fakeram*.lib $libdir/fakeregfile*.lib]
set macro_args {}
foreach lib $macro_libs {
  lappend macro_args -liberty $lib
}
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Expand the file lists here because common.f also names the macro simulation
# models, which must not reach synthesis.
proc expand_list {path} {
  set items {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [string map [list {${GDB_ROOT}} $::root] $line]]
    if {$line eq "" || [string match "//*" $line] || [string match "*/dv/*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend items {*}[expand_list [string trim [string range $line 3 end]]]
    } elseif {[string match "+incdir+*" $line]} {
      lappend items -I [string range $line 8 end]
    } else {
      lappend items $line
    }
  }
  close $handle
  return $items
}

# The whole tile keeps its module hierarchy, so abc maps one module at a time
# instead of a single netlist of about a million cells.
set flat [expr {[info exists ::env(SYNTH_FLAT)] ? $::env(SYNTH_FLAT) : 1}]
set hier_args [expr {$flat ? {} : {--keep-hierarchy}}]
set flat_args [expr {$flat ? {-flatten} : {}}]

set define_args {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend define_args -D $define
  }
}

read_slang -D SYNTHESIS {*}$define_args --ignore-assertions --compat=vcs --top $top {*}$hier_args \
  {*}[expand_list $root/rtl/gdb_top.f]
setattr -unset init
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# Multipliers go through Booth and adders through a Kogge-Stone carry tree, and
# abc only maps the remaining logic, because abc rebuilds adders as ripple chains.
synth -top $top {*}$flat_args -booth -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge
yosys rename -wire

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

# Buffer and size in abc as well, because unbuffered fanout of several hundred
# would hide the logic depth in the timing report.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898"
close $constr
set script "+strash;&get -n;&st;&dch;&nf -D 3125;&st;&syn2;&if -g -K 6;&synch2;"
append script "&nf -D 3125;&put;buffer -c;topo;stime -c;upsize -c;dnsize -c"
abc -script $script -D 3125 -constr $out/abc.constr {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
check -assert -mapped
tee -q -o $out/stat.txt stat {*}$lib_args {*}$macro_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
