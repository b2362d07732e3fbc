// -----------------------------------------------------------------------------
// gdb_tb_bind.sv : binds the stream assertions into gdb_top
// -----------------------------------------------------------------------------

bind gdb_top gdb_tb_sva u_tb_sva (
    .*,
    .enable_i   (cfg.enable),
    .bfm_valid_i(u_bfm.beat_valid_o),
    .bfm_beat_i (u_bfm.beat_o),
    .csc_valid_i(u_csc.sw_valid_o),
    .csc_beat_i (u_csc.sw_o),
    .sw_valid_i (u_sw.out_valid_o),
    .sw_pair_i  (u_sw.out_o)
);
