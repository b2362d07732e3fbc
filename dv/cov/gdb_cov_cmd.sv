// -----------------------------------------------------------------------------
// gdb_cov_cmd.sv : late commit cover points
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

endmodule
