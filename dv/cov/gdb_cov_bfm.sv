// -----------------------------------------------------------------------------
// gdb_cov_bfm.sv : beamformer cover points and sum bound assertion
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cov_bfm (
    input logic clk_i,
    input logic rst_ni,

    // Decision point
    input logic decide_i,
    input logic head_i,
    input logic armed_now_i,
    input logic armed_past_i,
    input logic announced_i,
    input logic announce_agrees_i,
    input logic announce_bank_i,
    input logic active_bank_i,
    input logic swap_i,
    input logic cancel_i,
    input logic missed_i,
    input logic degraded_d_i,
    input logic degraded_q_i,

    // Sub-channel reads
    input logic        read_valid_i,
    input logic [ 1:0] read_active_i,
    input logic [ 7:0] read_sub0_i,
    input logic [ 7:0] read_sub1_i,
    input logic [10:0] read_beat_i,

    // Beamlet sums
    input logic [3:0] sat_i
);

  localparam int unsigned LastBeat = 1151;
  localparam logic [7:0] LastSub = 8'd255;

  // ---------------------------------------------------------------------------
  // Decision point of frame G, one point per row
  // ---------------------------------------------------------------------------
  cp_row_head_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && armed_now_i && head_i && swap_i);

  cp_row_announced_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && armed_now_i && !head_i && announced_i && announce_agrees_i && swap_i);

  cp_row_unannounced_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && armed_now_i && !head_i && !announced_i && cancel_i);

  cp_row_other_bank_cancel_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && armed_now_i && announced_i && !announce_agrees_i && cancel_i && missed_i);

  cp_row_past_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_i && armed_past_i && cancel_i);

  cp_row_unarmed_missed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && !armed_now_i && announced_i && announce_bank_i != active_bank_i && missed_i);

  cp_row_no_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && !swap_i && !cancel_i && !missed_i);

  // Degraded state entered and left again
  cp_degraded_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_i && degraded_d_i && !degraded_q_i);

  cp_degraded_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_i && degraded_q_i && !degraded_d_i);

  // ---------------------------------------------------------------------------
  // Edge sub-channels carrying traffic
  // ---------------------------------------------------------------------------
  cp_sub0_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i && ((read_active_i[0] && read_sub0_i == '0) ||
                       (read_active_i[1] && read_sub1_i == '0)));

  cp_sub255_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i && ((read_active_i[0] && read_sub0_i == LastSub) ||
                       (read_active_i[1] && read_sub1_i == LastSub)));

  // Every slot of one step active on the sub-channel of slot 0
  logic       same_q = 1'b0;
  logic [7:0] first_sub_q = '0;
  logic       beat_same;

  assign beat_same = read_active_i == 2'b11 && read_sub0_i == read_sub1_i &&
                     (read_beat_i == '0 || (same_q && read_sub0_i == first_sub_q));

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      same_q <= beat_same;
      if (read_beat_i == '0) first_sub_q <= read_sub0_i;
    end
  end

  cp_all_slots_one_sub :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i && read_beat_i == 11'(LastBeat) && beat_same);

  // ---------------------------------------------------------------------------
  // Beamlet sums
  // ---------------------------------------------------------------------------
  // Every sum stays below the 24-bit limit by construction, so a saturation
  // is a design error and not a case to cover
  `GDB_ASSERT(SumNeverSaturates, sat_i == '0, clk_i, rst_ni)

endmodule
