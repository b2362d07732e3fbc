// -----------------------------------------------------------------------------
// gdb_sw_gain.sv : beamlet gain and parity sign for one lane
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_sw_gain
  import gdb_pkg::*;
  import gdb_sw_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    half_i,
    input  logic        [ BinW-1:0] bin_i,
    input  logic                    negate_i,
    input  logic        [GainW-1:0] gain_i,
    input  gdb_cplx24_t             data_i,
    output gdb_sw_wr_t              wr_o,
    output logic        [      1:0] sat_o
);

  localparam int unsigned ProdW = CascW + GainW;
  localparam int unsigned RndW = ProdW - SwShift + 1;
  localparam logic signed [RndW-1:0] SatMax = RndW'((1 << (AnaW - 1)) - 1);
  localparam logic signed [RndW-1:0] SatMin = -SatMax;
  localparam logic signed [ProdW-1:0] Half = ProdW'((1 << (SwShift - 1)) - 1);

  // ---------------------------------------------------------------------------
  // Stage 1: product
  // ---------------------------------------------------------------------------
  logic mul_valid_q;
  logic mul_half_q;
  logic mul_negate_q;
  logic [BinW-1:0] mul_bin_q;
  logic signed [ProdW-1:0] mul_re_q;
  logic signed [ProdW-1:0] mul_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_half_q  <= 1'b0;
      mul_bin_q   <= '0;
    end else begin
      mul_valid_q <= valid_i;
      if (valid_i) begin
        mul_half_q <= half_i;
        mul_bin_q  <= bin_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mul_negate_q <= negate_i;
      mul_re_q     <= ProdW'(data_i.i) * ProdW'($signed(gain_i));
      mul_im_q     <= ProdW'(data_i.q) * ProdW'($signed(gain_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: convergent rounding
  // ---------------------------------------------------------------------------
  logic rnd_valid_q;
  logic rnd_half_q;
  logic rnd_negate_q;
  logic [BinW-1:0] rnd_bin_q;
  logic signed [RndW-1:0] rnd_re_q;
  logic signed [RndW-1:0] rnd_im_q;

  function automatic logic signed [RndW-1:0] round_prod(input logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] sum;
    sum = value + Half + $signed(ProdW'(value[SwShift]));
    return RndW'(sum >>> SwShift);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnd_valid_q <= 1'b0;
      rnd_half_q  <= 1'b0;
      rnd_bin_q   <= '0;
    end else begin
      rnd_valid_q <= mul_valid_q;
      if (mul_valid_q) begin
        rnd_half_q <= mul_half_q;
        rnd_bin_q  <= mul_bin_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      rnd_negate_q <= mul_negate_q;
      rnd_re_q     <= round_prod(mul_re_q);
      rnd_im_q     <= round_prod(mul_im_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: saturation and parity sign
  // ---------------------------------------------------------------------------
  gdb_cplx18_t clamped;
  logic clip_re;
  logic clip_im;

  function automatic logic signed [AnaW-1:0] clamp(input logic signed [RndW-1:0] value,
                                                   input logic negate);
    logic signed [RndW-1:0] limited;
    if (value > SatMax) limited = SatMax;
    else if (value < SatMin) limited = SatMin;
    else limited = value;
    return negate ? AnaW'(-limited) : AnaW'(limited);
  endfunction

  assign clip_re   = (rnd_re_q > SatMax) || (rnd_re_q < SatMin);
  assign clip_im   = (rnd_im_q > SatMax) || (rnd_im_q < SatMin);
  assign clamped.i = clamp(rnd_re_q, rnd_negate_q);
  assign clamped.q = clamp(rnd_im_q, rnd_negate_q);

  logic wr_valid_q;
  logic wr_half_q;
  logic [BinW-1:0] wr_bin_q;
  gdb_cplx18_t wr_data_q;
  logic [1:0] sat_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_half_q  <= 1'b0;
      wr_bin_q   <= '0;
      sat_cnt_q  <= '0;
    end else begin
      wr_valid_q <= rnd_valid_q;
      sat_cnt_q  <= rnd_valid_q ? 2'(clip_re) + 2'(clip_im) : 2'd0;
      if (rnd_valid_q) begin
        wr_half_q <= rnd_half_q;
        wr_bin_q  <= rnd_bin_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rnd_valid_q) begin
      wr_data_q <= clamped;
    end
  end

  assign wr_o  = '{valid: wr_valid_q, half: wr_half_q, bin: wr_bin_q, data: wr_data_q};
  assign sat_o = sat_cnt_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_KNOWN(WrValidKnown, wr_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(NoMostNegativeI, wr_valid_q |-> wr_data_q.i != $signed({1'b1, {(AnaW - 1) {1'b0}}}),
              clk_i, rst_ni)
  `GDB_ASSERT(NoMostNegativeQ, wr_valid_q |-> wr_data_q.q != $signed({1'b1, {(AnaW - 1) {1'b0}}}),
              clk_i, rst_ni)

endmodule
