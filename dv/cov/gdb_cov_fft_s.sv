// -----------------------------------------------------------------------------
// gdb_cov_fft_s.sv : inverse FFT saturation cover points
// -----------------------------------------------------------------------------

module gdb_cov_fft_s (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [10:0][2:0] sat_i
);

  // Points on separate lines, so verilator_coverage keeps them apart
  `define GDB_COV_SAT(name, index) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i[index]);

  // Stages with their twiddles
  `GDB_COV_SAT(cp_stage0_sat, 0)
  `GDB_COV_SAT(cp_stage1_sat, 1)
  `GDB_COV_SAT(cp_stage2_sat, 2)
  `GDB_COV_SAT(cp_stage3_sat, 3)
  `GDB_COV_SAT(cp_stage4_sat, 4)
  `GDB_COV_SAT(cp_stage5_sat, 5)
  `GDB_COV_SAT(cp_stage6_sat, 6)
  `GDB_COV_SAT(cp_stage7_sat, 7)
  `GDB_COV_SAT(cp_stage8_sat, 8)
  `GDB_COV_SAT(cp_stage9_sat, 9)
  `GDB_COV_SAT(cp_stage10_sat, 10)

  `undef GDB_COV_SAT

endmodule
