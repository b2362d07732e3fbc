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
`else
`define GDB_ASSERT(name, prop, clk, rst_n)
`define GDB_ASSUME(name, prop, clk, rst_n)
`define GDB_COVER(name, prop, clk, rst_n)
`define GDB_ASSERT_KNOWN(name, sig, clk, rst_n)
`define GDB_ASSERT_STABLE_UNTIL_READY(name, valid, ready, payload, clk, rst_n)
`define GDB_ASSERT_INIT(name, expr)
`endif

`endif
