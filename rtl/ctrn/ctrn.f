${GDB_ROOT}/rtl/ctrn/gdb_ctrn.sv
