// -----------------------------------------------------------------------------
// gdb_covar_cmul.sv : pipelined complex product a conj(b)
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_covar_cmul
  import gdb_pkg::*;
  import gdb_covar_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,
    input  gdb_covar_pair_t pair_i,
    input  gdb_cplx24_t     a_i,
    input  gdb_cplx24_t     b_i,
    output logic            valid_o,
    output gdb_covar_pair_t pair_o,
    output gdb_covar_prod_t prod_o,
    output logic            busy_o
);

  localparam int unsigned HighW = CascW - CovSplitW;
  localparam logic signed [CovProdW-1:0] ReBound = CovProdW'(1) <<< (2 * CascW - 1);

  function automatic gdb_covar_split_t split_mul(input logic signed [CascW-1:0] x,
                                                 input logic signed [CascW-1:0] y);
    logic signed [HighW-1:0] y_high;
    logic signed [CovSplitW:0] y_low;
    gdb_covar_split_t result;
    y_high      = y[CascW-1:CovSplitW];
    y_low       = {1'b0, y[CovSplitW-1:0]};
    result.high = gdb_covar_part_t'(x) * gdb_covar_part_t'(y_high);
    result.low  = gdb_covar_part_t'(x) * gdb_covar_part_t'(y_low);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // ii = a.i b.i, qq = a.q b.q, qi = a.q b.i, iq = a.i b.q
  logic mul_valid_q;
  gdb_covar_pair_t mul_pair_q;
  gdb_covar_split_t ii_q, qq_q, qi_q, iq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mul_pair_q <= pair_i;
      ii_q       <= split_mul(a_i.i, b_i.i);
      qq_q       <= split_mul(a_i.q, b_i.q);
      qi_q       <= split_mul(a_i.q, b_i.i);
      iq_q       <= split_mul(a_i.i, b_i.q);
    end
  end

  // ---------------------------------------------------------------------------
  // Halves of re and im
  // ---------------------------------------------------------------------------
  logic half_valid_q;
  gdb_covar_pair_t half_pair_q;
  gdb_covar_half_t re_high_q, re_low_q, im_high_q, im_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      half_pair_q <= mul_pair_q;
      re_high_q   <= CovHalfW'(ii_q.high) + CovHalfW'(qq_q.high);
      re_low_q    <= CovHalfW'(ii_q.low) + CovHalfW'(qq_q.low);
      im_high_q   <= CovHalfW'(qi_q.high) - CovHalfW'(iq_q.high);
      im_low_q    <= CovHalfW'(qi_q.low) - CovHalfW'(iq_q.low);
    end
  end

  // ---------------------------------------------------------------------------
  // Whole re and im
  // ---------------------------------------------------------------------------
  logic prod_valid_q;
  gdb_covar_pair_t prod_pair_q;
  gdb_covar_prod_t prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (half_valid_q) begin
      prod_pair_q <= half_pair_q;
      prod_q.re   <= (CovProdW'(re_high_q) <<< CovSplitW) + CovProdW'(re_low_q);
      prod_q.im   <= (CovProdW'(im_high_q) <<< CovSplitW) + CovProdW'(im_low_q);
    end
  end

  assign valid_o = prod_valid_q;
  assign pair_o  = prod_pair_q;
  assign prod_o  = prod_q;
  assign busy_o  = mul_valid_q || half_valid_q || prod_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // a conj(a) has no imaginary part, and |re| is at most 2^47
  `GDB_ASSERT(DiagonalImZero, prod_valid_q && prod_pair_q.diagonal |-> prod_q.im == '0, clk_i,
              rst_ni)
  `GDB_ASSERT(ReWithinBound, prod_valid_q |-> prod_q.re <= ReBound && prod_q.re >= -ReBound, clk_i,
              rst_ni)
  `GDB_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)

endmodule
