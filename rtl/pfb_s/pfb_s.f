// -----------------------------------------------------------------------------
// pfb_s.f : synthesis commutator sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/pfb_s/gdb_pfb_s_pkg.sv
${GDB_ROOT}/rtl/pfb_s/gdb_pfb_s_rot.sv
${GDB_ROOT}/rtl/pfb_s/gdb_pfb_s_sum.sv
${GDB_ROOT}/rtl/pfb_s/gdb_pfb_s_core.sv
${GDB_ROOT}/rtl/pfb_s/gdb_pfb_s.sv
