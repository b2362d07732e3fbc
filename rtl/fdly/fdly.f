// -----------------------------------------------------------------------------
// fdly.f : fine delay sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/fdly/gdb_fdly_pkg.sv
${GDB_ROOT}/rtl/fdly/gdb_fdly_tables.sv
${GDB_ROOT}/rtl/fdly/gdb_fdly_rot.sv
${GDB_ROOT}/rtl/fdly/gdb_fdly.sv
