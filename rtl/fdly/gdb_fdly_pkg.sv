// -----------------------------------------------------------------------------
// gdb_fdly_pkg.sv : fine delay widths and arithmetic
// -----------------------------------------------------------------------------

package gdb_fdly_pkg;

  import gdb_pkg::*;

  // ---------------------------------------------------------------------------
  // Phase index
  // ---------------------------------------------------------------------------
  localparam int unsigned PhaseW = 16;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned CoarseW = 6;
  localparam int unsigned FineW = 8;

  // c * d counts 1 / (256 K) turns, the phase index 1 / 65536 turns
  localparam int unsigned TurnW = (FdlyW - 1) + SubW;
  localparam int unsigned PhaseShift = PhaseW - TurnW;

  // B(l) as its sine and its cosine below 1.0, both non-negative
  localparam int unsigned FineSinW = 11;
  localparam int unsigned FineDeficitW = 5;

  typedef struct packed {
    logic [FineSinW-1:0]     sin;
    logic [FineDeficitW-1:0] deficit;
  } gdb_fdly_fine_t;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdW = 2 * TwW;
  localparam int unsigned SumW = ProdW + 1;

  // Every rounded table product lies within 1.0 plus one LSB
  localparam logic signed [TwW-1:0] FactorMax = TwW'(2 ** TwFrac + 1);

  // Clamps of one sample, I and Q
  localparam int unsigned ClipW = 2;
  localparam int unsigned MaxSatPerCycle = ClipW * NumGroups;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  // rnd(value, 16) of a table product, without saturation
  function automatic logic signed [TwW-1:0] round_factor(input logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] biased;
    biased = value + SumW'(2 ** (TwFrac - 1) - 1) + $signed(SumW'(value[TwFrac]));
    return TwW'(biased >>> TwFrac);
  endfunction

endpackage
