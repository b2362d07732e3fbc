// -----------------------------------------------------------------------------
// gdb_pfb_s_sum.sv : synthesis tap products, sum and output scaling
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_s_sum
  import gdb_pkg::*;
  import gdb_pfb_s_pkg::*;
#(
    parameter bit Imag = 1'b0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  valid_i,
    input  gdb_cplx18_t [PfbSTaps-1:0]            tap_i,
    input  logic        [PfbSTaps-1:0][CoefW-1:0] coef_i,
    output logic                                  valid_o,
    output logic signed [   FeedW-1:0]            sample_o,
    output logic                                  sat_o
);

  localparam int unsigned Level1 = PfbSTaps / 4;
  localparam int unsigned RndW = PfbSSumW - PfbSShift + 1;
  localparam logic signed [RndW-1:0] SatMax = RndW'((1 << (FeedW - 1)) - 1);
  localparam logic signed [RndW-1:0] SatMin = -SatMax;
  localparam logic signed [PfbSSumW-1:0] Half = PfbSSumW'((1 << (PfbSShift - 1)) - 1);

  `GDB_ASSERT_INIT(TapsGroupOfFour, PfbSTaps % 4 == 0 && (Level1 == 6 || Level1 == 2))

  // ---------------------------------------------------------------------------
  // Stage 1: products
  // ---------------------------------------------------------------------------
  logic [5:0] valid_q;
  gdb_pfbs_prod_t [PfbSTaps-1:0] prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned j = 0; j < PfbSTaps; j++) begin
        prod_q[j] <= PfbSProdW'(Imag ? tap_i[j].q : tap_i[j].i) * PfbSProdW'($signed(coef_i[j]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: groups of four
  // ---------------------------------------------------------------------------
  gdb_pfbs_sum_t [Level1-1:0] quad_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int unsigned k = 0; k < Level1; k++) begin
        quad_q[k] <= (PfbSSumW'(prod_q[4*k]) + PfbSSumW'(prod_q[4*k+1])) +
            (PfbSSumW'(prod_q[4*k+2]) + PfbSSumW'(prod_q[4*k+3]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: two partial sums
  // ---------------------------------------------------------------------------
  gdb_pfbs_sum_t [1:0] pair_q;

  if (Level1 == 6) begin : g_six
    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        pair_q[0] <= (quad_q[0] + quad_q[1]) + (quad_q[2] + quad_q[3]);
        pair_q[1] <= quad_q[4] + quad_q[5];
      end
    end
  end else begin : g_two
    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        pair_q <= quad_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: total
  // ---------------------------------------------------------------------------
  gdb_pfbs_sum_t total_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      total_q <= pair_q[0] + pair_q[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: convergent rounding
  // ---------------------------------------------------------------------------
  logic signed [RndW-1:0] rnd_q;

  function automatic logic signed [RndW-1:0] round_sum(input logic signed [PfbSSumW-1:0] value);
    logic signed [PfbSSumW-1:0] sum;
    sum = value + Half + $signed(PfbSSumW'(value[PfbSShift]));
    return RndW'(sum >>> PfbSShift);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      rnd_q <= round_sum(total_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: symmetric saturation
  // ---------------------------------------------------------------------------
  logic signed [FeedW-1:0] sample_q;
  logic sat_q;
  logic clip;

  assign clip = (rnd_q > SatMax) || (rnd_q < SatMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else if (flush_i) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= valid_q[4] && clip;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      if (rnd_q > SatMax) sample_q <= FeedW'(SatMax);
      else if (rnd_q < SatMin) sample_q <= FeedW'(SatMin);
      else sample_q <= FeedW'(rnd_q);
    end
  end

  assign valid_o  = valid_q[5];
  assign sample_o = sample_q;
  assign sat_o    = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_KNOWN(ValidKnown, valid_q, clk_i, rst_ni)
  `GDB_ASSERT(NoMostNegative, valid_o |-> sample_o != $signed({1'b1, {(FeedW - 1) {1'b0}}}), clk_i,
              rst_ni)
  `GDB_ASSERT(SatOnlyWhenValid, sat_o |-> valid_o, clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> valid_q == '0 && !sat_q, clk_i, rst_ni)

endmodule
