// -----------------------------------------------------------------------------
// pfb_a.f : analysis polyphase filter sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/pfb_a/gdb_pfb_a_mac.sv
${GDB_ROOT}/rtl/pfb_a/gdb_pfb_a.sv
