# -----------------------------------------------------------------------------
# gdb_csc_progress.sby : bounded progress check of gdb_csc
# -----------------------------------------------------------------------------

# The real local FIFO is kept and the upstream is held silent. A head beat
# must leave within 88 cycles, and the search depth of 96 cycles bounds it.

[options]
mode bmc
depth 96
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --ignore-initial --top gdb_csc_formal -G WaitBound=88 -f csc.f
cutpoint w:u_dut.up_valid w:u_dut.up w:u_dut.up_discard w:u_dut.up_discard_alt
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
gdb_sim_sram_formal.sv
gdb_csc_formal.sv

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
gdb_sim_sram_formal.sv
gdb_csc_formal.sv
