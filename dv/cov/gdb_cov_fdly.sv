// -----------------------------------------------------------------------------
// gdb_cov_fdly.sv : fine delay set, adoption and saturation cover points
// -----------------------------------------------------------------------------

module gdb_cov_fdly
  import gdb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            enable_i,
    input logic                            in_valid_i,
    input logic                            in_cal_i,
    input logic [     SubW-1:0]            in_sub_i,
    input logic [NumGroups-1:0][FdlyW-1:0] delay_i,
    input logic                            adopted_i,
    input logic                            adopt_set_i,
    input logic [NumGroups-1:0][      1:0] clip_i
);

  // Every build reads the cover modules, and only gdb_pkg is in all of them
  localparam int unsigned PhaseW = 16;
  localparam int unsigned TurnW = (FdlyW - 1) + SubW;
  localparam int unsigned PhaseShift = PhaseW - TurnW;

  // Quarter turn of each lane, from the phase index of its input
  logic [NumGroups-1:0][1:0] quarter;
  logic [3:0] quarter_seen;
  logic both_clamp;

  always_comb begin
    quarter_seen = '0;
    both_clamp   = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      logic signed [TurnW-1:0] turn;
      logic [PhaseW-1:0] phase;
      turn = TurnW'($signed(in_sub_i) * $signed(delay_i[g]));
      phase = PhaseW'(-turn) << PhaseShift;
      quarter[g] = phase[PhaseW-1-:2];
      quarter_seen[quarter[g]] = in_valid_i && enable_i;
      both_clamp |= clip_i[g] == '1;
    end
  end

  // Samples of each set
  cp_set0_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && enable_i && !in_cal_i);

  cp_set1_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && enable_i && in_cal_i);

  // Adoption into each set, and with a sample of the other set in flight
  cp_adopt_set0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_i && !adopt_set_i);

  cp_adopt_set1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_i && adopt_set_i);

  cp_adopt_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_i && in_valid_i && enable_i);

  // Quarter turns
  cp_quarter0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quarter_seen[0]);

  cp_quarter1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quarter_seen[1]);

  cp_quarter2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quarter_seen[2]);

  cp_quarter3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quarter_seen[3]);

  // Saturation, and a sample whose I and Q both clamp
  cp_output_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clip_i != '0);

  cp_output_sat_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_clamp);

endmodule
