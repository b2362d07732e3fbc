# -----------------------------------------------------------------------------
# gdb_csc_order.sby : one tagged local beat through the gdb_csc FIFO
# -----------------------------------------------------------------------------

# The real local FIFO is kept and the upstream block is cut at its outputs.
# Tags, the enable, the upstream and the downstream ready are free. One local
# beat, picked by the solver, carries a mark, and the harness follows it into
# the FIFO, to the head, into the output registers and out of the tile. It
# reaches the head after exactly the pops of the beats ahead of it, is never
# lost while the tile stays enabled unless it is discarded as a beat with no
# open step, and leaves once, in its place among the beats sent. The packed
# memory model lets the harness state the mark of every FIFO word, so the
# proof closes by induction at depth 3.

[options]
mode prove
depth 3
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --ignore-initial --top gdb_csc_formal -G Order=1 -f csc.f
cutpoint w:u_dut.up_valid w:u_dut.up w:u_dut.up_discard w:u_dut.up_discard_second
cutpoint w:u_dut.up_empty
prep -top gdb_csc_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_ram_rf_cell.sv
../rtl/common/gdb_fifo.sv
../rtl/csc/gdb_csc_pkg.sv
../rtl/csc/gdb_csc_up.sv
../rtl/csc/gdb_csc.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_packed.sv
gdb_csc_formal.sv
gdb_formal_probe.sv
gdb_csc_fifo_bind.sv

[file csc.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_ram_1r1w.sv
gdb_ram_rf_cell.sv
gdb_fifo.sv
gdb_csc_pkg.sv
gdb_csc_up.sv
gdb_csc.sv
gdb_sim_macros.sv
gdb_sim_sram_packed.sv
gdb_csc_formal.sv
gdb_formal_probe.sv
gdb_csc_fifo_bind.sv
