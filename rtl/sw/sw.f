// -----------------------------------------------------------------------------
// sw.f : channel switch sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/sw/gdb_sw_pkg.sv
${GDB_ROOT}/rtl/sw/gdb_sw_gain.sv
${GDB_ROOT}/rtl/sw/gdb_sw_tbl.sv
${GDB_ROOT}/rtl/sw/gdb_sw.sv
