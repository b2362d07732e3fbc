// -----------------------------------------------------------------------------
// gdb_cov_pfb_s.sv : synthesis saturation and feeder FIFO cover points
// -----------------------------------------------------------------------------

module gdb_cov_pfb_s (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] sat_i,
    input logic       full_i,
    input logic       drop_i
);

  cp_output_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i);

  // Feeder FIFO at its 512 samples, and a sample dropped
  cp_feed_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

  cp_feed_fifo_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

endmodule
