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
  localparam int unsigned TwAddrW = 8;

  // Input register, eight butterflies, three twiddle stages and the output register
  localparam int unsigned BfLatency = (FftAPoints - 1) + FftAStages;
  localparam int unsigned RotLatency = 4;
  localparam int unsigned FftALatency = 1 + BfLatency + 3 * RotLatency + 1;

  // Steps without a gap keep up to two tags in flight
  localparam int unsigned TagDepth = (FftALatency + ElemPerGroup * FftAPoints) /
      (ElemPerGroup * FftAPoints) + 1;

  // Every stage reports at most two clamps for each of the four lanes in a cycle
  localparam int unsigned MaxSatPerCycle = (FftAStages + 3) * 2 * NumGroups;

  localparam int unsigned WideW = AnaW + 5;
  localparam logic signed [WideW-1:0] Max18 = WideW'(2 ** (AnaW - 1) - 1);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef cplx18_t [NumGroups-1:0] lanes_t;

  typedef struct packed {
    logic signed [TwW-1:0] q;
    logic signed [TwW-1:0] i;
  } tw_t;

  typedef struct packed {
    logic                   clip;
    logic signed [AnaW-1:0] value;
  } sat18_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  function automatic sat18_t clamp18(input logic signed [WideW-1:0] value);
    sat18_t result;
    if (value > Max18) begin
      result = '{clip: 1'b1, value: AnaW'(Max18)};
    end else if (value < -Max18) begin
      result = '{clip: 1'b1, value: AnaW'(-Max18)};
    end else begin
      result = '{clip: 1'b0, value: $signed(value[AnaW-1:0])};
    end
    return result;
  endfunction

  // S(value, shift, 18) for a butterfly output, shift 0 or 1
  function automatic sat18_t round_sat_bf(input logic signed [AnaW+1:0] value, input logic shift);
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
  function automatic sat18_t round_sat_tw(input logic signed [2*AnaW:0] value);
    return clamp18(
        WideW'((value + (2 * AnaW + 1)'(2 ** (TwFrac - 1) - 1) + $signed(
            (2 * AnaW + 1)'(value[TwFrac]))) >>> TwFrac)
    );
  endfunction

endpackage
