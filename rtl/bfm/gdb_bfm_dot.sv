// -----------------------------------------------------------------------------
// gdb_bfm_dot.sv : 16-element complex dot product, round and saturate
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_bfm_dot
  import gdb_pkg::*;
  import gdb_bfm_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      valid_i,
    input  gdb_cplx18_t [NumElem-1:0] x_i,
    input  gdb_cplx16_t [NumElem-1:0] w_i,
    output logic                      valid_o,
    output gdb_cplx24_t               z_o,
    output logic        [        1:0] sat_o
);

  localparam int unsigned Lat = 5;
  localparam int unsigned Quads = NumElem / 4;
  localparam int unsigned MaxMag = (1 << (CascW - 1)) - 1;

  logic [Lat-1:0] valid_d, valid_q;

  assign valid_d = {valid_q[Lat-2:0], valid_i};
  assign valid_o = valid_q[Lat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  logic signed [ProdW-1:0] prod_ii_q[NumElem];
  logic signed [ProdW-1:0] prod_qq_q[NumElem];
  logic signed [ProdW-1:0] prod_iq_q[NumElem];
  logic signed [ProdW-1:0] prod_qi_q[NumElem];

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumElem; e++) begin
      prod_ii_q[e] <= ProdW'(x_i[e].i) * ProdW'(w_i[e].i);
      prod_qq_q[e] <= ProdW'(x_i[e].q) * ProdW'(w_i[e].q);
      prod_iq_q[e] <= ProdW'(x_i[e].i) * ProdW'(w_i[e].q);
      prod_qi_q[e] <= ProdW'(x_i[e].q) * ProdW'(w_i[e].i);
    end
  end

  // ---------------------------------------------------------------------------
  // Complex products
  // ---------------------------------------------------------------------------
  gdb_bfm_prod_t [NumElem-1:0] cprod_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumElem; e++) begin
      cprod_q[e].i <= CplxProdW'(prod_ii_q[e]) - CplxProdW'(prod_qq_q[e]);
      cprod_q[e].q <= CplxProdW'(prod_iq_q[e]) + CplxProdW'(prod_qi_q[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree, two levels per stage
  // ---------------------------------------------------------------------------
  gdb_bfm_acc_t [Quads-1:0] quad_q;
  gdb_bfm_acc_t             sum_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Quads; g++) begin
      quad_q[g].i <= DotW'(cprod_q[4*g].i) + DotW'(cprod_q[4*g+1].i)
                   + (DotW'(cprod_q[4*g+2].i) + DotW'(cprod_q[4*g+3].i));
      quad_q[g].q <= DotW'(cprod_q[4*g].q) + DotW'(cprod_q[4*g+1].q)
                   + (DotW'(cprod_q[4*g+2].q) + DotW'(cprod_q[4*g+3].q));
    end
  end

  if (Quads == 4) begin : g_four
    always_ff @(posedge clk_i) begin
      sum_q.i <= (quad_q[0].i + quad_q[1].i) + (quad_q[2].i + quad_q[3].i);
      sum_q.q <= (quad_q[0].q + quad_q[1].q) + (quad_q[2].q + quad_q[3].q);
    end
  end else begin : g_one
    always_ff @(posedge clk_i) begin
      sum_q <= quad_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Convergent rounding and symmetric saturation, S(., 15, 24)
  // ---------------------------------------------------------------------------
  function automatic logic signed [DotW-BfmShift:0] round_value(input logic signed [DotW-1:0] a);
    logic signed [DotW:0] wide, bias, biased;
    wide   = (DotW + 1)'(a);
    bias   = (DotW + 1)'((1 << (BfmShift - 1)) - 1 + int'(a[BfmShift]));
    biased = wide + bias;
    return (DotW - BfmShift + 1)'(biased >>> BfmShift);
  endfunction

  logic signed [DotW-BfmShift:0] round_i, round_q;
  logic sat_i, sat_q;
  gdb_cplx24_t z_d;

  assign round_i = round_value(sum_q.i);
  assign round_q = round_value(sum_q.q);

  always_comb begin
    sat_i = 1'b0;
    sat_q = 1'b0;
    z_d.i = CascW'(round_i);
    z_d.q = CascW'(round_q);
    if (round_i > $signed((DotW - BfmShift + 1)'(MaxMag))) begin
      z_d.i = CascW'(MaxMag);
      sat_i = 1'b1;
    end else if (round_i < -$signed((DotW - BfmShift + 1)'(MaxMag))) begin
      z_d.i = -CascW'(MaxMag);
      sat_i = 1'b1;
    end
    if (round_q > $signed((DotW - BfmShift + 1)'(MaxMag))) begin
      z_d.q = CascW'(MaxMag);
      sat_q = 1'b1;
    end else if (round_q < -$signed((DotW - BfmShift + 1)'(MaxMag))) begin
      z_d.q = -CascW'(MaxMag);
      sat_q = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    z_o   <= z_d;
    sat_o <= 2'(sat_i) + 2'(sat_q);
  end

  `GDB_ASSERT_INIT(QuadsSupported, NumElem % 4 == 0 && (Quads == 4 || Quads == 1))
  `GDB_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `GDB_ASSERT(ResultKnown, valid_o |-> !$isunknown(z_o), clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> valid_q == '0, clk_i, rst_ni)

endmodule
