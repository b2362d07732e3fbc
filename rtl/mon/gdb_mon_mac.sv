// -----------------------------------------------------------------------------
// gdb_mon_mac.sv : time-shared monitor products and accumulators
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_mon_mac
  import gdb_pkg::*;
  import gdb_mon_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          clear_i,
    input  logic          sample_i,
    input  gdb_cplx24_t   sum_i,
    input  gdb_cplx24_t   ew_i,
    input  gdb_cplx24_t   ns_i,
    output logic          busy_o,
    output gdb_mon_sums_t sums_o
);

  // One operand is negated before the multiplier, so it takes one more bit
  localparam int unsigned OpAW = CascW + 1;
  localparam int unsigned OpBW = CascW;
  localparam int unsigned ProdW = 2 * CascW;

  // ---------------------------------------------------------------------------
  // Product sequence
  // ---------------------------------------------------------------------------
  logic run_q;
  logic [MonOpW-1:0] op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      op_q  <= '0;
    end else if (sample_i) begin
      run_q <= 1'b1;
      op_q  <= '0;
    end else if (run_q) begin
      run_q <= op_q != MonOpW'(MonOps - 1);
      op_q  <= op_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  gdb_mon_op_t op;
  gdb_cplx24_t b_src;
  logic signed [OpAW-1:0] a_d;
  logic signed [OpBW-1:0] b_d;

  assign op = mon_op(op_q);

  always_comb begin
    unique case (op.b_src)
      SrcEw:   b_src = ew_i;
      SrcNs:   b_src = ns_i;
      default: b_src = sum_i;
    endcase
    a_d = op.a_q ? OpAW'(sum_i.q) : OpAW'(sum_i.i);
    if (op.a_neg) a_d = -a_d;
    b_d = op.b_q ? b_src.q : b_src.i;
  end

  logic mul_valid_q;
  gdb_mon_acc_e mul_acc_q;
  logic signed [OpAW-1:0] a_q;
  logic signed [OpBW-1:0] b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_acc_q   <= AccPower;
    end else begin
      mul_valid_q <= run_q;
      if (run_q) begin
        mul_acc_q <= op.acc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_q) begin
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Product stage
  // ---------------------------------------------------------------------------
  // Parts are at most 2^23 in magnitude, so every product fits 48 bits
  logic signed [OpAW+OpBW-1:0] prod_full;
  logic prod_valid_q;
  gdb_mon_acc_e prod_acc_q;
  logic signed [ProdW-1:0] prod_q;

  assign prod_full = a_q * b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_acc_q   <= AccPower;
    end else begin
      prod_valid_q <= mul_valid_q;
      if (mul_valid_q) begin
        prod_acc_q <= mul_acc_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      prod_q <= ProdW'(prod_full);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate stage, one shared adder
  // ---------------------------------------------------------------------------
  gdb_mon_sums_t sums_q;
  logic signed [MonAccW-1:0] acc_cur;
  logic signed [MonAccW-1:0] acc_next;

  always_comb begin
    unique case (prod_acc_q)
      AccEwRe: acc_cur = sums_q.ew_re;
      AccEwIm: acc_cur = sums_q.ew_im;
      AccNsRe: acc_cur = sums_q.ns_re;
      AccNsIm: acc_cur = sums_q.ns_im;
      default: acc_cur = sums_q.power;
    endcase
    acc_next = acc_cur + {{(MonAccW - ProdW) {prod_q[ProdW-1]}}, prod_q};
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      sums_q <= '0;
    end else if (prod_valid_q) begin
      unique case (prod_acc_q)
        AccEwRe: sums_q.ew_re <= acc_next;
        AccEwIm: sums_q.ew_im <= acc_next;
        AccNsRe: sums_q.ns_re <= acc_next;
        AccNsIm: sums_q.ns_im <= acc_next;
        default: sums_q.power <= acc_next;
      endcase
    end
  end

  assign busy_o = run_q || mul_valid_q || prod_valid_q;
  assign sums_o = sums_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(SampleWhileIdle, sample_i |-> !busy_o, clk_i, rst_ni)
  `GDB_ASSERT(ClearWhileIdle, clear_i |-> !busy_o && !sample_i, clk_i, rst_ni)
  `GDB_ASSERT(ProductFits, mul_valid_q |-> prod_full[OpAW+OpBW-1] == prod_full[ProdW-1], clk_i,
              rst_ni)
  `GDB_ASSERT(PowerNotNegative, prod_valid_q |=> !sums_q.power[MonAccW-1], clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)

endmodule
