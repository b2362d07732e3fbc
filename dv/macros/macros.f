${GDB_ROOT}/dv/macros/gdb_sim_sram.sv
${GDB_ROOT}/dv/macros/gdb_sim_macros.sv
