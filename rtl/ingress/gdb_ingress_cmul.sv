// -----------------------------------------------------------------------------
// gdb_ingress_cmul.sv : delay line and complex gain for eight elements
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ingress_cmul
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        in_valid_i,
    input  logic        [CmulSlotW-1:0] in_slot_i,
    input  gdb_cplx14_t                 in_sample_i,
    input  logic        [   DelayW-1:0] in_delay_i,
    input  gdb_cplx16_t                 in_gain_i,
    input  logic        [    HistW-1:0] in_wptr_i,
    input  logic        [   DelayW-1:0] in_fill_i,
    output logic                        out_valid_o,
    output logic        [CmulSlotW-1:0] out_slot_o,
    output gdb_cplx16_t                 out_data_o,
    output logic        [          1:0] out_sat_o
);

  localparam int unsigned RamDepth = ElemPerCmul << HistW;
  localparam int unsigned RamAddrW = CmulSlotW + HistW;
  localparam int unsigned ProdW = ElemInW + GainW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RndW = SumW + 1;
  localparam int unsigned Stages = 5;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  logic [Stages-1:0] valid_d, valid_q;
  logic [Stages-1:0][CmulSlotW-1:0] slot_q;

  assign valid_d = flush_i ? '0 : {valid_q[Stages-2:0], in_valid_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      slot_q  <= '0;
    end else begin
      valid_q   <= valid_d;
      slot_q[0] <= in_slot_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        slot_q[s] <= slot_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic [RamAddrW-1:0] waddr, raddr;
  logic        [HistW-1:0] rptr;
  gdb_cplx14_t             rdata;

  assign rptr  = in_wptr_i - in_delay_i[HistW-1:0];
  assign waddr = {in_slot_i, in_wptr_i};
  assign raddr = {in_slot_i, rptr};

  gdb_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(gdb_cplx14_t))
  ) u_delay_ram (
      .clk_i  (clk_i),
      .we_i   (in_valid_i),
      .waddr_i(waddr),
      .wdata_i(in_sample_i),
      .re_i   (in_valid_i),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // The RAM returns the old word when the read meets the write, so a zero
  // delay takes the sample straight from the input.
  logic    bypass_q;
  logic    zero_q;
  gdb_cplx14_t sample_q;
  gdb_cplx16_t gain1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
      zero_q   <= 1'b0;
    end else begin
      bypass_q <= (in_delay_i == '0);
      zero_q   <= (in_delay_i > in_fill_i);
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q <= in_sample_i;
    gain1_q  <= in_gain_i;
  end

  // ---------------------------------------------------------------------------
  // Delayed sample select
  // ---------------------------------------------------------------------------
  gdb_cplx14_t delayed_q;
  gdb_cplx16_t gain2_q;

  always_ff @(posedge clk_i) begin
    if (zero_q) begin
      delayed_q <= '0;
    end else if (bypass_q) begin
      delayed_q <= sample_q;
    end else begin
      delayed_q <= rdata;
    end
    gain2_q <= gain1_q;
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  logic signed [ProdW-1:0] prod_ii_q, prod_qq_q, prod_iq_q, prod_qi_q;

  always_ff @(posedge clk_i) begin
    prod_ii_q <= ProdW'(delayed_q.i) * ProdW'(gain2_q.i);
    prod_qq_q <= ProdW'(delayed_q.q) * ProdW'(gain2_q.q);
    prod_iq_q <= ProdW'(delayed_q.i) * ProdW'(gain2_q.q);
    prod_qi_q <= ProdW'(delayed_q.q) * ProdW'(gain2_q.i);
  end

  // ---------------------------------------------------------------------------
  // Complex sum
  // ---------------------------------------------------------------------------
  logic signed [SumW-1:0] sum_re_q, sum_im_q;

  always_ff @(posedge clk_i) begin
    sum_re_q <= SumW'(prod_ii_q) - SumW'(prod_qq_q);
    sum_im_q <= SumW'(prod_iq_q) + SumW'(prod_qi_q);
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [RndW-1:0] Half = 2 ** (IngShift - 1) - 1;
  localparam logic signed [RndW-1:0] MaxOut = (1 << (IngW - 1)) - 1;

  function automatic logic [IngW:0] round_sat(input logic signed [SumW-1:0] value);
    logic signed [RndW-1:0] biased;
    logic signed [RndW-1:0] rounded;
    logic        [IngW-1:0] result;
    logic                   clamp;
    biased  = RndW'(value) + Half + $signed(RndW'(value[IngShift]));
    rounded = biased >>> IngShift;
    clamp   = 1'b0;
    result  = rounded[IngW-1:0];
    if (rounded > MaxOut) begin
      result = IngW'(MaxOut);
      clamp  = 1'b1;
    end else if (rounded < -MaxOut) begin
      result = IngW'(-MaxOut);
      clamp  = 1'b1;
    end
    return {clamp, result};
  endfunction

  logic [IngW:0] res_re, res_im;
  gdb_cplx16_t       out_q;
  logic        [1:0] sat_q;

  assign res_re = round_sat(sum_re_q);
  assign res_im = round_sat(sum_im_q);

  always_ff @(posedge clk_i) begin
    out_q.i <= $signed(res_re[IngW-1:0]);
    out_q.q <= $signed(res_im[IngW-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (valid_q[Stages-2] && !flush_i) begin
      sat_q <= {res_im[IngW], res_re[IngW]};
    end else begin
      sat_q <= '0;
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_slot_o  = slot_q[Stages-1];
  assign out_data_o  = out_q;
  assign out_sat_o   = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(DelayInRange, in_valid_i |-> in_delay_i <= DelayW'(MaxDelay), clk_i, rst_ni)
  `GDB_ASSERT(SatOnlyValid, out_sat_o != '0 |-> out_valid_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
