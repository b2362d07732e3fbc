// -----------------------------------------------------------------------------
// gdb_cov_scrub.sv : scrubber write-back race cover points
// -----------------------------------------------------------------------------

module gdb_cov_scrub (
    input logic clk_i,
    input logic rst_ni,
    input logic wb_drop_i,
    input logic pending_hit_i,
    input logic wb_dropped_i,
    input logic shadow_drop_i
);

  // A table write reaches the word after the scrubber read it
  cp_wb_drop_table_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_drop_i || pending_hit_i);

  // The write-back would meet a beamformer read of its bank
  cp_wb_drop_bfm_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_dropped_i);

  // A command write reaches the shadow word first
  cp_wb_drop_shadow_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shadow_drop_i);

endmodule
