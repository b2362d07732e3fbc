// -----------------------------------------------------------------------------
// gdb_cov_csc.sv : cascade upstream cases cover points
// -----------------------------------------------------------------------------

module gdb_cov_csc (
    input logic clk_i,
    input logic rst_ni,

    input logic tag_err_i,
    input logic beat_err_i,
    input logic skew_ovf_i,
    input logic bank_err_i,
    input logic send_pair_i,
    input logic up_degraded_i,
    input logic fire_i,
    input logic out_degraded_i,
    input logic count_alone_i,
    input logic send_filler_i,
    input logic discard_local_i,
    input logic step_drop_i,
    input logic absent_i,
    input logic up_take_i,
    input logic first_waits_i,

    input logic [3:0] sat_i
);

  // Upstream beats
  cp_up_wrong_tag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tag_err_i);

  cp_up_beat_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_err_i);

  cp_up_past_skew_fifo :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skew_ovf_i);

  cp_up_bank_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_err_i);

  cp_up_degraded_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) send_pair_i && up_degraded_i);

  // Output beats
  cp_out_degraded_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire_i && out_degraded_i);

  cp_local_sent_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_alone_i);

  cp_local_alone_no_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_alone_i && absent_i);

  cp_upstream_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) absent_i && up_take_i);

  cp_absent_first_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_waits_i);

  cp_filler_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) send_filler_i);

  cp_local_discarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) discard_local_i);

  cp_step_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_drop_i);

  // Cascade sum
  cp_sum_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i);

endmodule
