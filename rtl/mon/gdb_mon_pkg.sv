// -----------------------------------------------------------------------------
// gdb_mon_pkg.sv : monitor unit types and product schedule
// -----------------------------------------------------------------------------

package gdb_mon_pkg;

  import gdb_pkg::*;

  // ---------------------------------------------------------------------------
  // Product schedule length
  // ---------------------------------------------------------------------------
  // Ten real products per sample on one multiplier
  localparam int unsigned MonOps = 10;
  localparam int unsigned MonOpW = $clog2(MonOps);

  // ---------------------------------------------------------------------------
  // Accumulators and operands
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AccPower = 3'd0,
    AccEwRe  = 3'd1,
    AccEwIm  = 3'd2,
    AccNsRe  = 3'd3,
    AccNsIm  = 3'd4
  } gdb_mon_acc_e;

  typedef struct packed {
    logic signed [MonAccW-1:0] ns_im;
    logic signed [MonAccW-1:0] ns_re;
    logic signed [MonAccW-1:0] ew_im;
    logic signed [MonAccW-1:0] ew_re;
    logic signed [MonAccW-1:0] power;
  } gdb_mon_sums_t;

  typedef enum logic [1:0] {
    SrcSum = 2'd0,
    SrcEw  = 2'd1,
    SrcNs  = 2'd2
  } gdb_mon_src_e;

  // Operand a is always a part of S, operand b a part of S, D_EW or D_NS
  typedef struct packed {
    logic         a_q;
    logic         a_neg;
    gdb_mon_src_e b_src;
    logic         b_q;
    gdb_mon_acc_e acc;
  } gdb_mon_op_t;

  // ---------------------------------------------------------------------------
  // Unit state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MonIdle  = 3'd0,
    MonArmed = 3'd1,
    MonOpen  = 3'd2,
    MonDrain = 3'd3,
    MonWrite = 3'd4
  } gdb_mon_state_e;

  // ---------------------------------------------------------------------------
  // Product schedule
  // ---------------------------------------------------------------------------
  function automatic gdb_mon_op_t mon_op(input logic [MonOpW-1:0] index);
    gdb_mon_op_t op;
    op = '{a_q: 1'b0, a_neg: 1'b0, b_src: SrcSum, b_q: 1'b0, acc: AccPower};
    unique case (index)
      4'd0: op = '{a_q: 1'b0, a_neg: 1'b0, b_src: SrcSum, b_q: 1'b0, acc: AccPower};
      4'd1: op = '{a_q: 1'b1, a_neg: 1'b0, b_src: SrcSum, b_q: 1'b1, acc: AccPower};
      4'd2: op = '{a_q: 1'b0, a_neg: 1'b0, b_src: SrcEw, b_q: 1'b0, acc: AccEwRe};
      4'd3: op = '{a_q: 1'b1, a_neg: 1'b0, b_src: SrcEw, b_q: 1'b1, acc: AccEwRe};
      4'd4: op = '{a_q: 1'b1, a_neg: 1'b0, b_src: SrcEw, b_q: 1'b0, acc: AccEwIm};
      4'd5: op = '{a_q: 1'b0, a_neg: 1'b1, b_src: SrcEw, b_q: 1'b1, acc: AccEwIm};
      4'd6: op = '{a_q: 1'b0, a_neg: 1'b0, b_src: SrcNs, b_q: 1'b0, acc: AccNsRe};
      4'd7: op = '{a_q: 1'b1, a_neg: 1'b0, b_src: SrcNs, b_q: 1'b1, acc: AccNsRe};
      4'd8: op = '{a_q: 1'b1, a_neg: 1'b0, b_src: SrcNs, b_q: 1'b0, acc: AccNsIm};
      4'd9: op = '{a_q: 1'b0, a_neg: 1'b1, b_src: SrcNs, b_q: 1'b1, acc: AccNsIm};
      default: ;
    endcase
    return op;
  endfunction

endpackage
