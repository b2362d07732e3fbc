// -----------------------------------------------------------------------------
// gdb_cov_ingress.sv : ingress saturation and lane FIFO cover points
// -----------------------------------------------------------------------------

module gdb_cov_ingress (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] sat_i,
    input logic       full_i,
    input logic       overflow_i
);

  cp_gain_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i);

  // Element FIFO full on an enabled lane, and a sample lost to it
  cp_lane_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

  cp_lane_fifo_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overflow_i);

endmodule
