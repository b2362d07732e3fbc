// -----------------------------------------------------------------------------
// gdb_fft_pkg.sv : butterfly arithmetic shared by both FFTs
// -----------------------------------------------------------------------------

package gdb_fft_pkg;

  import gdb_pkg::*;

  localparam int unsigned WideW = AnaW + 5;
  localparam logic signed [WideW-1:0] Max18 = WideW'(2 ** (AnaW - 1) - 1);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [TwW-1:0] q;
    logic signed [TwW-1:0] i;
  } gdb_fft_tw_t;

  typedef struct packed {
    logic                   clip;
    logic signed [AnaW-1:0] value;
  } gdb_fft_sat18_t;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  function automatic gdb_fft_sat18_t clamp18(input logic signed [WideW-1:0] value);
    gdb_fft_sat18_t result;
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
  function automatic gdb_fft_sat18_t round_sat_bf(input logic signed [AnaW+1:0] value,
                                                  input logic shift);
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
  function automatic gdb_fft_sat18_t round_sat_tw(input logic signed [2*AnaW:0] value);
    return clamp18(
        WideW'((value + (2 * AnaW + 1)'(2 ** (TwFrac - 1) - 1) + $signed(
            (2 * AnaW + 1)'(value[TwFrac]))) >>> TwFrac)
    );
  endfunction

endpackage
