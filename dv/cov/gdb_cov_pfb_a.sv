// -----------------------------------------------------------------------------
// gdb_cov_pfb_a.sv : analysis filter saturation cover point
// -----------------------------------------------------------------------------

module gdb_cov_pfb_a (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [7:0] sat_i
);

  cp_filter_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i);

endmodule
