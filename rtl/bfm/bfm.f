// -----------------------------------------------------------------------------
// bfm.f : beamformer sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/bfm/gdb_bfm_pkg.sv
${GDB_ROOT}/rtl/bfm/gdb_bfm_tables.sv
${GDB_ROOT}/rtl/bfm/gdb_bfm_dot.sv
${GDB_ROOT}/rtl/bfm/gdb_bfm.sv
