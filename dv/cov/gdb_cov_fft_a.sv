// -----------------------------------------------------------------------------
// gdb_cov_fft_a.sv : analysis FFT saturation cover points
// -----------------------------------------------------------------------------

module gdb_cov_fft_a (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [10:0][3:0] sat_i
);

  // Points on separate lines, so verilator_coverage keeps them apart
  `define GDB_COV_SAT(name, index) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i[index]);

  // Butterfly stages
  `GDB_COV_SAT(cp_stage0_sat, 0)
  `GDB_COV_SAT(cp_stage1_sat, 1)
  `GDB_COV_SAT(cp_stage2_sat, 2)
  `GDB_COV_SAT(cp_stage3_sat, 3)
  `GDB_COV_SAT(cp_stage4_sat, 4)
  `GDB_COV_SAT(cp_stage5_sat, 5)
  `GDB_COV_SAT(cp_stage6_sat, 6)
  `GDB_COV_SAT(cp_stage7_sat, 7)

  // Twiddle steps after pairs 0 to 2
  `GDB_COV_SAT(cp_twiddle0_sat, 8)
  `GDB_COV_SAT(cp_twiddle1_sat, 9)
  `GDB_COV_SAT(cp_twiddle2_sat, 10)

  `undef GDB_COV_SAT

endmodule
