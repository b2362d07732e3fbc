// -----------------------------------------------------------------------------
// gdb_disable_lib.svh : unit testbench disable driver
// -----------------------------------------------------------------------------
//
// Include inside a unit testbench that provides clk and enable.

// Clears the enable for off cycles, from the next falling edge. The caller
// keeps the input idle.
task automatic disable_for(input int off);
  @(negedge clk);
  enable = 1'b0;
  repeat (off) @(negedge clk);
  enable = 1'b1;
endtask
