// -----------------------------------------------------------------------------
// gdb_fft_s_pkg.sv : inverse FFT local types and arithmetic
// -----------------------------------------------------------------------------

package gdb_fft_s_pkg;

  import gdb_pkg::*;

  // ---------------------------------------------------------------------------
  // Dimensions
  // ---------------------------------------------------------------------------
  localparam int unsigned FftSPoints = FeedK;
  localparam int unsigned FftSLog2 = $clog2(FftSPoints);
  localparam int unsigned PosW = FftSLog2 - 1;
  localparam int unsigned TwAddrW = FftSLog2 - 1;
  localparam int unsigned StageSatW = 3;

  // Input register, stage 0, ten commutator and stage pairs, output register
  localparam int unsigned BfLatency = 5;
  localparam int unsigned CommLatency = (FftSPoints / 2 - 1) + (FftSStages - 1);
  localparam int unsigned FftSLatency = 1 + 1 + CommLatency + (FftSStages - 1) * BfLatency + 1;

  // Steps without a gap keep up to three tags in flight
  localparam int unsigned TagDepth = (FftSLatency + FftSPoints / 2) / (FftSPoints / 2) + 1;

  // A stage clamps at most its twiddle output (I, Q) and both butterfly outputs
  localparam int unsigned MaxSatPerCycle = FftSStages * 6;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef gdb_cplx18_t [1:0] gdb_fft_s_pair_data_t;

endpackage
