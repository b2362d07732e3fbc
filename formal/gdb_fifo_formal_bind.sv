// -----------------------------------------------------------------------------
// gdb_fifo_formal_bind.sv : memory taps for the RAM build of gdb_fifo
// -----------------------------------------------------------------------------

// Output stage entries
bind gdb_fifo gdb_formal_probe #(.Width(Width)) u_stage0 (.word_i(g_ram.out_q[0]));
bind gdb_fifo gdb_formal_probe #(.Width(Width)) u_stage1 (.word_i(g_ram.out_q[1]));

// Register file words in use at depths up to 5
bind gdb_sim_sram gdb_formal_probe #(.Width(Width)) u_word0 (.word_i(mem[0]));
bind gdb_sim_sram gdb_formal_probe #(.Width(Width)) u_word1 (.word_i(mem[1]));
bind gdb_sim_sram gdb_formal_probe #(.Width(Width)) u_word2 (.word_i(mem[2]));
bind gdb_sim_sram gdb_formal_probe #(.Width(Width)) u_word3 (.word_i(mem[3]));
bind gdb_sim_sram gdb_formal_probe #(.Width(Width)) u_word4 (.word_i(mem[4]));
