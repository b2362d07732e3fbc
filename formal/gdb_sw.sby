# -----------------------------------------------------------------------------
# gdb_sw.sby : write-once proof of the gdb_sw buffer
# -----------------------------------------------------------------------------

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --ignore-initial --top gdb_sw_formal -f sw.f
prep -top gdb_sw_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_secded_pkg.sv
../rtl/common/gdb_secded_dec.sv
../rtl/common/gdb_ram_sp.sv
../rtl/common/gdb_ram_sp_cell.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_ram_rf_cell.sv
../rtl/sw/gdb_sw_pkg.sv
../rtl/sw/gdb_sw_gain.sv
../rtl/sw/gdb_sw_tbl.sv
../rtl/sw/gdb_sw.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_formal.sv
gdb_sw_formal.sv

[file sw.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_secded_pkg.sv
gdb_secded_dec.sv
gdb_ram_sp.sv
gdb_ram_sp_cell.sv
gdb_ram_1r1w.sv
gdb_ram_rf_cell.sv
gdb_sw_pkg.sv
gdb_sw_gain.sv
gdb_sw_tbl.sv
gdb_sw.sv
gdb_sim_macros.sv
gdb_sim_sram_formal.sv
gdb_sw_formal.sv
