// -----------------------------------------------------------------------------
// gdb_assert.svh : assertion macros
// -----------------------------------------------------------------------------

`ifndef GDB_ASSERT_SVH
`define GDB_ASSERT_SVH

`ifndef SYNTHESIS
`define GDB_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define GDB_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define GDB_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define GDB_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `GDB_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define GDB_ASSERT_STABLE_UNTIL_READY(name, valid, ready, payload, clk, rst_n) \
  `GDB_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define GDB_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: %s", `"name`"); \
  end

// Flush of a streaming pipeline. idle must hold the cycle after a flush, and
// quiet from a flush or reset until start takes the next step. Declares
// flush_quiet_q, so it is used once in a module.
`define GDB_ASSERT_FLUSH(flush, start, idle, quiet, clk, rst_n) \
  logic flush_quiet_q; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) begin \
      flush_quiet_q <= 1'b1; \
    end else if (flush) begin \
      flush_quiet_q <= 1'b1; \
    end else if (start) begin \
      flush_quiet_q <= 1'b0; \
    end \
  end \
  `GDB_ASSERT(FlushToIdle, (flush) |=> (idle), clk, rst_n) \
  `GDB_ASSERT(QuietUntilStep, flush_quiet_q |-> (quiet), clk, rst_n)
`else
`define GDB_ASSERT(name, prop, clk, rst_n)
`define GDB_ASSUME(name, prop, clk, rst_n)
`define GDB_COVER(name, prop, clk, rst_n)
`define GDB_ASSERT_KNOWN(name, sig, clk, rst_n)
`define GDB_ASSERT_STABLE_UNTIL_READY(name, valid, ready, payload, clk, rst_n)
`define GDB_ASSERT_INIT(name, expr)
`define GDB_ASSERT_FLUSH(flush, start, idle, quiet, clk, rst_n)
`endif

`endif
