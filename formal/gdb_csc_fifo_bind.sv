// -----------------------------------------------------------------------------
// gdb_csc_fifo_bind.sv : output stage taps of the gdb_csc FIFOs
// -----------------------------------------------------------------------------

// Both FIFOs of gdb_csc are RAM builds, so both have the two-entry stage
bind gdb_fifo gdb_formal_probe #(.Width(Width)) u_stage0 (.word_i(g_ram.out_q[0]));
bind gdb_fifo gdb_formal_probe #(.Width(Width)) u_stage1 (.word_i(g_ram.out_q[1]));
