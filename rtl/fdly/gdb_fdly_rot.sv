// -----------------------------------------------------------------------------
// gdb_fdly_rot.sv : fine delay rotator of one lane
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fdly_rot
  import gdb_pkg::*;
  import gdb_fft_pkg::*;
  import gdb_fdly_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    in_valid_i,
    input  logic        [ SubW-1:0] in_sub_i,
    input  logic        [FdlyW-1:0] in_delay_i,
    input  gdb_cplx18_t             in_data_i,
    output gdb_cplx18_t             out_data_o,
    output logic        [ClipW-1:0] clip_o
);

  // Registers from input to output, the sample waits for the factor in stage 5
  localparam int unsigned Stages = 8;
  localparam int unsigned DataStages = 5;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [Stages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: phase index
  // ---------------------------------------------------------------------------
  logic signed [SubW-1:0] signed_sub;
  logic signed [FdlyW-1:0] delay;
  logic signed [TurnW-1:0] turn;
  logic [PhaseW-1:0] phase_q;
  gdb_cplx18_t [DataStages:1] data_q;

  // The natural index read as two's complement is c
  assign signed_sub = $signed(in_sub_i);
  assign delay      = $signed(in_delay_i);
  assign turn       = TurnW'(signed_sub * delay);

  always_ff @(posedge clk_i) begin
    phase_q   <= PhaseW'(-turn) << PhaseShift;
    data_q[1] <= in_data_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: table factors
  // ---------------------------------------------------------------------------
  logic [QuarterW-1:0] quarter;
  logic [CoarseW-1:0] coarse;
  logic [FineW-1:0] fine;
  gdb_fft_tw_t coarse_factor;
  gdb_fdly_fine_t fine_factor;
  logic [QuarterW-1:0] quarter2_q, quarter3_q, quarter4_q;

  assign {quarter, coarse, fine} = phase_q;

  gdb_fdly_tables u_tables (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .coarse_i(coarse),
      .fine_i  (fine),
      .coarse_o(coarse_factor),
      .fine_o  (fine_factor)
  );

  always_ff @(posedge clk_i) begin
    quarter2_q <= quarter;
    quarter3_q <= quarter2_q;
    quarter4_q <= quarter3_q;
    for (int unsigned s = 2; s <= DataStages; s++) begin
      data_q[s] <= data_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: table product
  // ---------------------------------------------------------------------------
  // B(l).i is 65536 less a deficit of at most 20, so A * B(l).i is taken as A
  // shifted by 16 less A times the deficit, which keeps the multipliers narrow.
  localparam int unsigned SinProdW = TwW + FineSinW + 1;
  localparam int unsigned DeficitProdW = TwW + FineDeficitW + 1;

  logic signed [FineSinW:0] fine_sin;
  logic signed [FineDeficitW:0] fine_deficit;
  logic signed [DeficitProdW-1:0] ab_ii_q, ab_qi_q;
  logic signed [SinProdW-1:0] ab_qq_q, ab_iq_q;
  gdb_fft_tw_t coarse3_q;
  logic signed [SumW-1:0] ab_re_q, ab_im_q;

  assign fine_sin     = $signed({1'b0, fine_factor.sin});
  assign fine_deficit = $signed({1'b0, fine_factor.deficit});

  always_ff @(posedge clk_i) begin
    ab_ii_q   <= coarse_factor.i * fine_deficit;
    ab_qi_q   <= coarse_factor.q * fine_deficit;
    ab_qq_q   <= coarse_factor.q * fine_sin;
    ab_iq_q   <= coarse_factor.i * fine_sin;
    coarse3_q <= coarse_factor;
    ab_re_q   <= (SumW'(coarse3_q.i) <<< TwFrac) - SumW'(ab_ii_q) - SumW'(ab_qq_q);
    ab_im_q   <= SumW'(ab_iq_q) + (SumW'(coarse3_q.q) <<< TwFrac) - SumW'(ab_qi_q);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rounding and quarter turn
  // ---------------------------------------------------------------------------
  logic signed [TwW-1:0] unit_i, unit_q;
  gdb_fft_tw_t factor_d, factor_q;

  assign unit_i = round_factor(ab_re_q);
  assign unit_q = round_factor(ab_im_q);

  always_comb begin
    case (quarter4_q)
      2'd0:    factor_d = '{q: unit_q, i: unit_i};
      2'd1:    factor_d = '{q: unit_i, i: -unit_q};
      2'd2:    factor_d = '{q: -unit_q, i: -unit_i};
      default: factor_d = '{q: -unit_i, i: unit_q};
    endcase
  end

  always_ff @(posedge clk_i) begin
    factor_q <= factor_d;
  end

  // ---------------------------------------------------------------------------
  // Stages 6 to 8: sample product, rounding, saturation
  // ---------------------------------------------------------------------------
  logic signed [ProdW-1:0] xv_ii_q, xv_qq_q, xv_iq_q, xv_qi_q;
  logic signed [SumW-1:0] xv_re_q, xv_im_q;
  gdb_fft_sat18_t re_sat, im_sat;
  gdb_cplx18_t out_q;

  always_ff @(posedge clk_i) begin
    xv_ii_q <= data_q[DataStages].i * factor_q.i;
    xv_qq_q <= data_q[DataStages].q * factor_q.q;
    xv_iq_q <= data_q[DataStages].i * factor_q.q;
    xv_qi_q <= data_q[DataStages].q * factor_q.i;
    xv_re_q <= SumW'(xv_ii_q) - SumW'(xv_qq_q);
    xv_im_q <= SumW'(xv_iq_q) + SumW'(xv_qi_q);
  end

  assign re_sat = round_sat_tw(xv_re_q);
  assign im_sat = round_sat_tw(xv_im_q);

  always_ff @(posedge clk_i) begin
    out_q <= '{q: im_sat.value, i: re_sat.value};
  end

  assign out_data_o = out_q;
  assign clip_o     = valid_q[Stages-1] ? {im_sat.clip, re_sat.clip} : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  localparam logic signed [TwW-1:0] One = TwW'(2 ** TwFrac);

  `GDB_ASSERT_INIT(StagesMatchLatency, Stages == FdlyLat)
  `GDB_ASSERT_INIT(PhaseScale, TurnW <= PhaseW)
  `GDB_ASSERT_KNOWN(ValidKnown, in_valid_i, clk_i, rst_ni)

  logic unit_in_range;
  assign unit_in_range = unit_i <= FactorMax && unit_i >= -FactorMax &&
      unit_q <= FactorMax && unit_q >= -FactorMax;

  `GDB_ASSERT(UnitRange, valid_q[4] |-> unit_in_range, clk_i, rst_ni)
  `GDB_ASSERT(ZeroPhaseIsOne,
              valid_q[1] && phase_q == '0 ##4 valid_q[5] |-> factor_q.i == One && factor_q.q == '0,
              clk_i, rst_ni)

endmodule
