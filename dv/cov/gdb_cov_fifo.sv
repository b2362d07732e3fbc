// -----------------------------------------------------------------------------
// gdb_cov_fifo.sv : element and feeder FIFO limit cover points
// -----------------------------------------------------------------------------

module gdb_cov_fifo (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i,
    input logic overflow_i
);

  cp_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

  cp_fifo_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overflow_i);

endmodule
