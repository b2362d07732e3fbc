# -----------------------------------------------------------------------------
# repair.tcl : pre-placement buffering of a synthesized top
# -----------------------------------------------------------------------------

set root     $::env(GDB_ROOT)
set top      $::env(SYNTH_TOP)
set out      $::env(SYNTH_OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

source $root/syn/libs.tcl

# Every master needs an abstract before the netlist links
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform/lef/fakeram*.lef $platform/lef/fakeregfile*.lef] {
  read_lef $lef
}

# The whole tile keeps its module hierarchy, so the netlist written below
# still names every cell by its unit path, as gdb_top.sdc expects.
read_verilog $out/$top.v
link_design -hier $top

set gdb_pre_placement 1
read_sdc $root/syn/gdb_top.sdc
source $platform/setRC.tcl

# Same dont_use list as synthesis and the layout flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Buffering
# -----------------------------------------------------------------------------
set cells_before [sta::network_leaf_instance_count]

# Without placement every pin sits at the origin, so the slew, capacitance and
# wire-length repair of repair_design, which splits wires, has nothing to work
# on (on gdb_csc it found slew violations and inserted no buffer). The
# pre-placement round buffers by gain every net whose loads are too large for
# its driver, most critical loads nearest, and resizes the drivers, much as a
# layout would for a fanout that crosses a unit boundary.
repair_design -pre_placement -verbose

set cells_after [sta::network_leaf_instance_count]
puts [format "repair %s cells %d buffers %d" $top $cells_after \
  [expr {$cells_after - $cells_before}]]

write_verilog $out/${top}_repaired.v
