// -----------------------------------------------------------------------------
// csc.f : cascade adder sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/csc/gdb_csc_pkg.sv
${GDB_ROOT}/rtl/csc/gdb_csc_up.sv
${GDB_ROOT}/rtl/csc/gdb_csc.sv
