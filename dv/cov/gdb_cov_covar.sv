// -----------------------------------------------------------------------------
// gdb_cov_covar.sv : covariance window and result cover points
// -----------------------------------------------------------------------------

module gdb_cov_covar (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       done_i,
    input logic [7:0] status_i,
    input logic [4:0] slots_i,
    input logic       odd_i,
    input logic       samples_zero_i,
    input logic       bank_changed_i,
    input logic       cal_changed_i,
    input logic       degraded_beat_i,
    input logic       entry_stall_i,
    input logic       abort_in_run_i
);

  // Window shape when COV_DONE is raised
  cp_cov_slots_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && slots_i == 5'd2);

  cp_cov_slots_16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && slots_i == 5'd16);

  cp_cov_first_even :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && !odd_i);

  cp_cov_first_odd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && odd_i);

  // Result block contents
  cp_cov_empty_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && samples_zero_i);

  cp_cov_bank_changed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && bank_changed_i);

  cp_cov_cal_changed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && cal_changed_i);

  cp_cov_map_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h12);

  cp_cov_degraded_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) degraded_beat_i);

  // COV_STATUS when COV_DONE is raised
  cp_cov_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h01);

  cp_cov_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h07);

  cp_cov_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && status_i == 8'h11);

  // Entry stream and disable timing
  cp_cov_entry_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_stall_i);

  cp_cov_abort_in_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_run_i);

endmodule
