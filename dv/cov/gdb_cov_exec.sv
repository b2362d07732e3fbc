// -----------------------------------------------------------------------------
// gdb_cov_exec.sv : reset in mid-command cover point
// -----------------------------------------------------------------------------

module gdb_cov_exec (
    input logic clk_i,
    input logic rst_ni,
    input logic busy_i
);

  // Testbench-side samples of the cycle before, so the reset itself is seen
  logic live_q = 1'b0;
  logic busy_q = 1'b0;

  always_ff @(posedge clk_i) begin
    live_q <= rst_ni;
    busy_q <= busy_i;
  end

  cp_reset_mid_command :
  cover property (@(posedge clk_i) !rst_ni && live_q && busy_q);

endmodule
