// -----------------------------------------------------------------------------
// gdb_cov_exec.sv : command execution cover points
// -----------------------------------------------------------------------------

module gdb_cov_exec
  import gdb_pkg::*;
(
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

  // cov refusals by cause, each with the earlier checks passed. The bind
  // passes no cov signals, so they are taken from the bound gdb_cmd_exec.
  logic cov_decode, cov_fields_ok;
  logic few_slots, many_slots, past_end, no_frames, unaligned, page_cross;

  assign cov_decode = (gdb_cmd_exec.state_q == ExecDecode) && (gdb_cmd_exec.opcode == OpCov);
  assign cov_fields_ok = cov_decode && !gdb_cmd_exec.cov_rsv;
  assign few_slots = cov_fields_ok && gdb_cmd_exec.cov_few_slots;
  assign many_slots = cov_fields_ok && gdb_cmd_exec.cov_many_slots;
  assign past_end = cov_fields_ok && !gdb_cmd_exec.cov_few_slots &&
      !gdb_cmd_exec.cov_many_slots && gdb_cmd_exec.cov_past_end;
  assign no_frames = cov_fields_ok && !gdb_cmd_exec.cov_few_slots &&
      !gdb_cmd_exec.cov_many_slots && !gdb_cmd_exec.cov_past_end && gdb_cmd_exec.cov_no_frames;
  assign unaligned = cov_fields_ok && !gdb_cmd_exec.cov_few_slots &&
      !gdb_cmd_exec.cov_many_slots && !gdb_cmd_exec.cov_past_end &&
      !gdb_cmd_exec.cov_no_frames && gdb_cmd_exec.cov_unaligned;
  assign page_cross = cov_fields_ok && !gdb_cmd_exec.cov_few_slots &&
      !gdb_cmd_exec.cov_many_slots && !gdb_cmd_exec.cov_past_end &&
      !gdb_cmd_exec.cov_no_frames && !gdb_cmd_exec.cov_unaligned && gdb_cmd_exec.cov_page_cross;

  cp_cov_refuse_few_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni) few_slots);

  cp_cov_refuse_many_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni) many_slots);

  cp_cov_refuse_past_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) past_end);

  cp_cov_refuse_no_frames :
  cover property (@(posedge clk_i) disable iff (!rst_ni) no_frames);

  cp_cov_refuse_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unaligned);

  cp_cov_refuse_page_cross :
  cover property (@(posedge clk_i) disable iff (!rst_ni) page_cross);

  cp_cov_refuse_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cov_decode && gdb_cmd_exec.verdict == StCovBusy);

  cp_cov_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gdb_cmd_exec.cov_start_o);

endmodule
