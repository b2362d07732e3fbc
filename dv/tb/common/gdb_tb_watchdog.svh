// -----------------------------------------------------------------------------
// gdb_tb_watchdog.svh : cycle watchdog of a unit testbench
// -----------------------------------------------------------------------------
//
// Include inside a unit testbench that provides cycle, its count of clock
// cycles from time 0, and the localparam WatchdogCycles. +watchdog=<cycles>
// sets another bound for one run.

int unsigned watchdog_cycles = WatchdogCycles;

initial begin
  void'($value$plusargs("watchdog=%d", watchdog_cycles));
  wait (cycle >= watchdog_cycles);
  $display("FAIL: %m watchdog at cycle %0d", cycle);
  $fatal(1, "watchdog");
end
