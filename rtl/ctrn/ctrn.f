// -----------------------------------------------------------------------------
// ctrn.f : corner turn sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/ctrn/gdb_ctrn.sv
