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

  localparam int unsigned WideW = SynW + 5;
  localparam logic signed [WideW-1:0] Max18 = WideW'(2 ** (SynW - 1) - 1);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef cplx18_t [1:0] pair_data_t;

  typedef struct packed {
    logic signed [TwW-1:0] q;
    logic signed [TwW-1:0] i;
  } tw_t;

  typedef struct packed {
    logic                   clip;
    logic signed [SynW-1:0] value;
  } sat18_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  function automatic sat18_t clamp18(input logic signed [WideW-1:0] value);
    sat18_t result;
    if (value > Max18) begin
      result = '{clip: 1'b1, value: SynW'(Max18)};
    end else if (value < -Max18) begin
      result = '{clip: 1'b1, value: SynW'(-Max18)};
    end else begin
      result = '{clip: 1'b0, value: $signed(value[SynW-1:0])};
    end
    return result;
  endfunction

  // S(value, shift, 18) for a butterfly output, shift 0 or 1
  function automatic sat18_t round_sat_bf(input logic signed [SynW+1:0] value, input logic shift);
    logic signed [WideW-1:0] wide, rounded;
    wide = WideW'(value);
    if (shift) begin
      rounded = (wide + $signed(WideW'(value[1]))) >>> 1;
    end else begin
      rounded = wide;
    end
    return clamp18(rounded);
  endfunction

  // S(value, 16, 18) for a twiddle product
  function automatic sat18_t round_sat_tw(input logic signed [2*SynW:0] value);
    return clamp18(
        WideW'((value + (2 * SynW + 1)'(2 ** (TwFrac - 1) - 1) + $signed(
            (2 * SynW + 1)'(value[TwFrac]))) >>> TwFrac)
    );
  endfunction

endpackage
