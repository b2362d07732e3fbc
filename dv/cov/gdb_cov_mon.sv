// -----------------------------------------------------------------------------
// gdb_cov_mon.sv : monitor result status cover points
// -----------------------------------------------------------------------------

module gdb_cov_mon (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       done_i,
    input logic [7:0] status_i
);

  // MON_STATUS when MON_DONE is raised
  cp_mon_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h01);

  cp_mon_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h07);

  cp_mon_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h11);

  cp_mon_map_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h12);

endmodule
