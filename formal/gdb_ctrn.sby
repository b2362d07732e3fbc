# -----------------------------------------------------------------------------
# gdb_ctrn.sby : half ownership proof of gdb_ctrn
# -----------------------------------------------------------------------------

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --ignore-initial --top gdb_ctrn_formal -f ctrn.f
prep -top gdb_ctrn_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_ram_sp.sv
../rtl/common/gdb_ram_sp_cell.sv
../rtl/ctrn/gdb_ctrn.sv
gdb_sim_sram_formal.sv
../dv/macros/gdb_sim_macros.sv
gdb_ctrn_formal.sv

[file ctrn.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_ram_sp.sv
gdb_ram_sp_cell.sv
gdb_ctrn.sv
gdb_sim_sram_formal.sv
gdb_sim_macros.sv
gdb_ctrn_formal.sv
