// -----------------------------------------------------------------------------
// gdb_cov_cmd.sv : late commit and cov burst cover points
// -----------------------------------------------------------------------------

module gdb_cov_cmd (
    input logic clk_i,
    input logic rst_ni,

    input logic        late_i,
    input logic        head_i,
    input logic [31:0] commit_frame_i,
    input logic        step_start_i,
    input logic [31:0] pos_frame_i,
    input logic [ 7:0] pos_step_i
);

  localparam logic [7:0] AnnounceStep = 8'd252;

  logic [31:0] frames_ahead;
  assign frames_ahead = commit_frame_i - pos_frame_i;

  // Head, late from step 252 of frame F - 1
  cp_late_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_i && head_i);

  cp_late_head_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      late_i && head_i && step_start_i && pos_step_i == AnnounceStep && frames_ahead == 32'd1);

  // Every other tile, late from step 0 of frame F
  cp_late_other :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_i && !head_i);

  cp_late_other_step0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      late_i && !head_i && step_start_i && pos_step_i == '0 && frames_ahead == '0);

  // cov result bursts, taken from the write arbiter of the bound gdb_cmd
  logic cov_entry_grant, other_grant, cov_mid_block;

  assign cov_entry_grant = gdb_cmd.u_axi.u_wr.take_cov_entry;
  assign other_grant = gdb_cmd.u_axi.u_wr.take_mon || gdb_cmd.u_axi.u_wr.take_stats ||
      gdb_cmd.u_axi.u_wr.take_ring;
  assign cov_mid_block = gdb_cmd.u_axi.u_wr.cov_open && !gdb_cmd.u_axi.u_wr.cov_header_q &&
      (gdb_cmd.u_axi.u_wr.cov_bursts_q != '0);

  cp_cov_burst_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cov_entry_grant && gdb_cmd.u_axi.u_wr.cov_bursts_q != '0);

  cp_cov_other_between_bursts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) other_grant && cov_mid_block);

  cp_cov_entry_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gdb_cmd.u_axi.u_wr.cov_skid_valid_q);

  cp_cov_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      gdb_cmd.u_axi.u_wr.cov_done_o && gdb_cmd.u_axi.u_wr.cov_err_o);

endmodule
