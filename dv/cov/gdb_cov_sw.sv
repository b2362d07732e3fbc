// -----------------------------------------------------------------------------
// gdb_cov_sw.sv : switch feeder bin cover points
// -----------------------------------------------------------------------------

module gdb_cov_sw (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 1:0] write_i,
    input logic [10:0] bin0_i,
    input logic [10:0] bin1_i,
    input logic [ 3:0] sat_i
);

  localparam logic [10:0] LastBin = 11'd2047;

  cp_bin0_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (write_i[0] && bin0_i == '0) || (write_i[1] && bin1_i == '0));

  cp_bin2047_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (write_i[0] && bin0_i == LastBin) || (write_i[1] && bin1_i == LastBin));

  cp_gain_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i);

endmodule
