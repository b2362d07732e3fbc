# -----------------------------------------------------------------------------
# flatten.tcl : ASAP7 netlist to flat gates for Verilator
# -----------------------------------------------------------------------------
yosys -import

set top    $::env(FLAT_TOP)
set in     $::env(FLAT_IN)
set out    $::env(FLAT_OUT)
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# Cell functions
# -----------------------------------------------------------------------------
# Each cell takes its logic from the Liberty files that synth.tcl maps onto,
# so the gates and flops are those of the netlist and nothing comes from the RTL.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty -ignore_miss_func $libdir/asap7sc7p5t_$group
}

# Memory macros stay black boxes, for the models in dv/macros
foreach lib [glob $libdir/fakeram*.lib $libdir/fakeregfile*.lib] {
  read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
read_verilog $in
hierarchy -check -top $top

# Only the cells are inlined, into each module of the netlist. Flattening the
# whole tile as well grew past 12 GB in the flatten pass and was stopped,
# because every wire of every cell got a copy of its full hierarchical name.
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy *_ASAP7_75t_*
flatten -noscopeinfo

# Every wire but the ports loses its name before the clean-up. Kept as aliases,
# the cell pin names made the output ten times larger, and opt_clean -purge
# took several minutes on a unit of 170,000 cells.
yosys rename -hide w:*
opt_clean

# A cell left in place, or an output undriven because its Liberty function
# was missing, stops the run here instead of reaching the simulation.
select -assert-none t:*_ASAP7_75t_*
check -assert

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
tee -q -o [file rootname $out].stat.txt stat
write_verilog -noattr $out
