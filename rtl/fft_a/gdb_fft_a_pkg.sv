// -----------------------------------------------------------------------------
// gdb_fft_a_pkg.sv : analysis FFT local types and arithmetic
// -----------------------------------------------------------------------------

package gdb_fft_a_pkg;

  import gdb_pkg::*;

  // ---------------------------------------------------------------------------
  // Dimensions
  // ---------------------------------------------------------------------------
  localparam int unsigned FftAPoints = UserK;
  localparam int unsigned FftALog2 = $clog2(FftAPoints);
  localparam int unsigned PosW = $clog2(ElemPerGroup * FftAPoints);
  localparam int unsigned StageSatW = 4;
  localparam int unsigned TwAddrW = FftALog2;

  // Input register, the butterflies, a twiddle stage between stage pairs and
  // the output register
  localparam int unsigned BfLatency = (FftAPoints - 1) + FftAStages;
  localparam int unsigned RotLatency = 4;
  localparam int unsigned FftALatency = 1 + BfLatency + (FftAStages / 2 - 1) * RotLatency + 1;

  // Steps without a gap keep up to two tags in flight
  localparam int unsigned TagDepth = (FftALatency + ElemPerGroup * FftAPoints) /
      (ElemPerGroup * FftAPoints) + 1;

  // Every stage reports at most two clamps for each of the four lanes in a cycle
  localparam int unsigned MaxSatPerCycle = (FftAStages + 3) * 2 * NumGroups;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef gdb_cplx18_t [NumGroups-1:0] gdb_fft_a_lanes_t;

  // Feedback delay line word
  typedef struct packed {
    logic [StageSatW-1:0] sat;
    gdb_fft_a_lanes_t     data;
  } gdb_fft_a_word_t;

endpackage
