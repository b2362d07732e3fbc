// -----------------------------------------------------------------------------
// ingress.f : element ingress sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/ingress/gdb_ingress_pkg.sv
${GDB_ROOT}/rtl/ingress/gdb_ingress_cmul.sv
${GDB_ROOT}/rtl/ingress/gdb_ingress.sv
