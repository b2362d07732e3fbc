# -----------------------------------------------------------------------------
# gdb_csc.sby : step integrity proof of gdb_csc
# -----------------------------------------------------------------------------

# The local FIFO and the upstream block are cut at their outputs, which then
# take any value in any cycle. The proof covers every head beat and every
# upstream behaviour, so it holds for the real FIFOs.

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -D FORMAL --ignore-initial --top gdb_csc_formal -f csc.f
cutpoint w:u_dut.loc_valid w:u_dut.loc w:u_dut.loc_ready w:u_dut.loc_count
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
