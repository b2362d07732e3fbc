// -----------------------------------------------------------------------------
// common.f : packages, RAM wrappers and helpers shared by every unit
// -----------------------------------------------------------------------------

+incdir+${GDB_ROOT}/rtl/common
${GDB_ROOT}/rtl/gdb_pkg.sv
${GDB_ROOT}/rtl/common/gdb_secded_pkg.sv
${GDB_ROOT}/rtl/common/gdb_ram_pkg.sv
${GDB_ROOT}/rtl/common/gdb_fft_pkg.sv
${GDB_ROOT}/rtl/common/gdb_rst_sync.sv
${GDB_ROOT}/rtl/common/gdb_ram_sp.sv
${GDB_ROOT}/rtl/common/gdb_ram_1r1w.sv
${GDB_ROOT}/rtl/common/gdb_ram_sp_cell.sv
${GDB_ROOT}/rtl/common/gdb_ram_rf_cell.sv
${GDB_ROOT}/rtl/common/gdb_fifo.sv
${GDB_ROOT}/rtl/common/gdb_fft_in.sv
${GDB_ROOT}/rtl/common/gdb_delay.sv
${GDB_ROOT}/rtl/common/gdb_secded_enc.sv
${GDB_ROOT}/rtl/common/gdb_secded_dec.sv
