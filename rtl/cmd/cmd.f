// -----------------------------------------------------------------------------
// cmd.f : command unit sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/cmd/gdb_cmd_regs.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_cnt.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_sweep.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_shadow.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_scrub.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_ring.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_fetch.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_sched.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_cal.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_wr.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_axi.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_exec.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd_tbl_arb.sv
${GDB_ROOT}/rtl/cmd/gdb_cmd.sv
