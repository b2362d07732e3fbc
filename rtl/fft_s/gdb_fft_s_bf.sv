// -----------------------------------------------------------------------------
// gdb_fft_s_bf.sv : radix-2 decimation-in-time stage with twiddle
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_s_bf
  import gdb_pkg::*;
  import gdb_fft_s_pkg::*;
  import gdb_fft_pkg::*;
#(
    parameter int unsigned Stage = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                 [FftSStages-1:0] sched_i,
    output logic                 [FftSStages-1:0] sched_o,
    input  logic                                  in_valid_i,
    input  logic                                  in_first_i,
    input  gdb_fft_s_pair_data_t                  in_data_i,
    output logic                                  out_valid_o,
    output logic                                  out_first_o,
    output gdb_fft_s_pair_data_t                  out_data_o,
    output logic                 [ StageSatW-1:0] out_sat_o
);

  localparam int unsigned ProdW = 2 * SynW;
  localparam int unsigned Depth = (Stage == 0) ? 1 : BfLatency;

  // ---------------------------------------------------------------------------
  // Twiddled lower input
  // ---------------------------------------------------------------------------
  // x and t reach the butterfly together in the cycle that valid marks
  logic [Depth-1:0] valid_q, first_q;
  logic valid, first;
  gdb_cplx18_t x, t;
  logic [1:0] t_clip;

  if (Stage == 0) begin : g_unit
    gdb_fft_sat18_t t_re, t_im;

    // W(0) is 1.0, so the product reduces to the clamp of S(., 16, 18)
    assign t_re   = clamp18(WideW'(in_data_i[1].i));
    assign t_im   = clamp18(WideW'(in_data_i[1].q));
    assign t      = '{q: t_im.value, i: t_re.value};
    assign t_clip = {t_im.clip, t_re.clip};
    assign x      = in_data_i[0];
    assign valid  = in_valid_i;
    assign first  = in_valid_i && in_first_i;
  end else begin : g_twiddle
    logic [PosW-1:0] pos_q, pos;
    logic [TwAddrW-1:0] exponent;
    gdb_fft_tw_t tw;
    gdb_cplx18_t a1_q;
    gdb_cplx18_t [BfLatency-2:0] x_q;
    logic signed [ProdW-1:0] ii_q, qq_q, iq_q, qi_q;
    logic signed [ProdW:0] re_q, im_q;
    gdb_fft_sat18_t t_re, t_im;
    gdb_cplx18_t twiddled_q;
    logic [1:0] t_clip_q;

    // Exponent j * 1024 / 2^Stage with j the low Stage bits of the position
    assign pos      = (in_valid_i && in_first_i) ? '0 : pos_q;
    assign exponent = pos << (TwAddrW - Stage);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pos_q <= '0;
      end else if (flush_i) begin
        pos_q <= '0;
      end else begin
        pos_q <= pos + 1'b1;
      end
    end

    gdb_fft_s_twiddle u_twiddle (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .addr_i(exponent),
        .tw_o  (tw)
    );

    assign t_re = round_sat_tw(re_q);
    assign t_im = round_sat_tw(im_q);

    always_ff @(posedge clk_i) begin
      a1_q       <= in_data_i[1];
      x_q[0]     <= in_data_i[0];
      ii_q       <= a1_q.i * tw.i;
      qq_q       <= a1_q.q * tw.q;
      iq_q       <= a1_q.i * tw.q;
      qi_q       <= a1_q.q * tw.i;
      re_q       <= (ProdW + 1)'(ii_q) - (ProdW + 1)'(qq_q);
      im_q       <= (ProdW + 1)'(iq_q) + (ProdW + 1)'(qi_q);
      twiddled_q <= '{q: t_im.value, i: t_re.value};
      t_clip_q   <= {t_im.clip, t_re.clip};
      for (int unsigned d = 1; d < BfLatency - 1; d++) begin
        x_q[d] <= x_q[d-1];
      end
    end

    assign t      = twiddled_q;
    assign t_clip = valid ? t_clip_q : 2'b00;
    assign x      = x_q[BfLatency-2];
    assign valid  = valid_q[Depth-2];
    assign first  = first_q[Depth-2];
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  logic [FftSStages-1:0] sched_q;
  logic shift;
  gdb_fft_sat18_t sum_re, sum_im, diff_re, diff_im;
  gdb_fft_s_pair_data_t out_data_q;
  logic [StageSatW-1:0] sat_d, sat_q;

  // A step's first butterfly already needs the schedule it latches
  assign shift   = first ? sched_i[Stage] : sched_q[Stage];

  assign sum_re  = round_sat_bf((SynW + 2)'(x.i) + (SynW + 2)'(t.i), shift);
  assign sum_im  = round_sat_bf((SynW + 2)'(x.q) + (SynW + 2)'(t.q), shift);
  assign diff_re = round_sat_bf((SynW + 2)'(x.i) - (SynW + 2)'(t.i), shift);
  assign diff_im = round_sat_bf((SynW + 2)'(x.q) - (SynW + 2)'(t.q), shift);

  always_comb begin
    sat_d = '0;
    if (valid) begin
      sat_d = StageSatW'(t_clip[0]) + StageSatW'(t_clip[1]) + StageSatW'(sum_re.clip) +
          StageSatW'(sum_im.clip) + StageSatW'(diff_re.clip) + StageSatW'(diff_im.clip);
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q[0] <= '{q: sum_im.value, i: sum_re.value};
    out_data_q[1] <= '{q: diff_im.value, i: diff_re.value};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      sched_q <= '0;
      sat_q   <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      first_q <= '0;
      sat_q   <= '0;
    end else begin
      valid_q <= Depth'({valid_q, in_valid_i});
      first_q <= Depth'({first_q, in_valid_i && in_first_i});
      sat_q   <= sat_d;
      if (first) begin
        sched_q <= sched_i;
      end
    end
  end

  assign sched_o     = sched_q;
  assign out_data_o  = out_data_q;
  assign out_valid_o = valid_q[Depth-1];
  assign out_first_o = first_q[Depth-1];
  assign out_sat_o   = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(StageRange, Stage < FftSStages)
  `GDB_ASSERT(SatOnlyValid, !out_valid_o |-> out_sat_o == '0, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(ValidKnown, in_valid_i, clk_i, rst_ni)
  `GDB_ASSERT(InContiguous, in_valid_i && !in_first_i |-> $past(in_valid_i), clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> valid_q == '0 && first_q == '0 && sat_q == '0, clk_i, rst_ni)

endmodule
