// -----------------------------------------------------------------------------
// covar.f : covariance unit sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/covar/gdb_covar_pkg.sv
${GDB_ROOT}/rtl/covar/gdb_covar_seq.sv
${GDB_ROOT}/rtl/covar/gdb_covar_cmul.sv
${GDB_ROOT}/rtl/covar/gdb_covar_acc.sv
${GDB_ROOT}/rtl/covar/gdb_covar.sv
