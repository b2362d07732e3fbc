// -----------------------------------------------------------------------------
// mon.f : monitor beam sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/mon/gdb_mon_pkg.sv
${GDB_ROOT}/rtl/mon/gdb_mon_mac.sv
${GDB_ROOT}/rtl/mon/gdb_mon.sv
