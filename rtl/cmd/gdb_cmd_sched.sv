// -----------------------------------------------------------------------------
// gdb_cmd_sched.sv : frame-keyed commit scheduler state
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_sched
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tile state
    input logic enabled_i,
    input logic head_i,
    input logic preset_done_i,

    // Commit from execution
    input  logic              arm_i,
    input  logic              apply_i,
    input  logic              bank_i,
    input  logic [FrameW-1:0] frame_i,
    output logic              late_o,
    output logic              pending_o,
    output logic [       1:0] sealed_o,
    output logic              active_bank_o,

    // Beamformer
    output gdb_sched_t     sched_o,
    input  gdb_bfm_pos_t   pos_i,
    input  gdb_sched_evt_t evt_i,

    // Status, interrupts and counters
    output logic [      10:0] status_o,
    output logic [FrameW-1:0] frame_o,
    output logic              done_o,
    output logic              cancel_o,
    output logic              missed_o
);

  localparam int unsigned DoneW = $clog2(CommitDoneSteps + 1);

  // ---------------------------------------------------------------------------
  // Late check at execution
  // ---------------------------------------------------------------------------
  // A step start in this cycle already shows in pos_i, so a commit executed
  // in that cycle is late.
  logic [FrameW-1:0] frames_ahead;
  logic frame_reached, frame_last;

  assign frames_ahead = frame_i - pos_i.frame;
  assign frame_reached = frames_ahead[FrameW-1] || frames_ahead == '0;
  assign frame_last = frames_ahead == FrameW'(1);

  assign late_o = pos_i.valid &&
                  (frame_reached ||
                   (head_i && frame_last && pos_i.step >= StepW'(AnnounceFirstStep)));

  // ---------------------------------------------------------------------------
  // Armed and applied commit
  // ---------------------------------------------------------------------------
  logic armed_d, armed_q;
  logic applied_d, applied_q;
  logic bank_d, bank_q;
  logic [FrameW-1:0] frame_d, frame_q;
  logic active_d, active_q;
  logic [7:0] outcome_d, outcome_q;
  logic [DoneW-1:0] steps_d, steps_q;
  logic done, cancel;

  always_comb begin
    armed_d   = armed_q;
    applied_d = applied_q;
    bank_d    = bank_q;
    frame_d   = frame_q;
    active_d  = active_q;
    outcome_d = outcome_q;
    steps_d   = steps_q;
    done      = 1'b0;
    cancel    = 1'b0;

    // Outcome of an armed commit. A swap that the beamformer made in the
    // cycle of a preset stands, because step 0 already reads the new bank.
    if (armed_q) begin
      if (!enabled_i || evt_i.cancelled) begin
        armed_d   = 1'b0;
        outcome_d = StCancelled;
        cancel    = 1'b1;
      end else if (evt_i.swapped) begin
        armed_d   = 1'b0;
        applied_d = 1'b1;
        active_d  = bank_q;
        steps_d   = '0;
      end else if (preset_done_i) begin
        armed_d   = 1'b0;
        outcome_d = StCancelled;
        cancel    = 1'b1;
      end
    end

    // Completion once the old bank has left the switch. Disable stops every
    // read of it at once.
    if (applied_q) begin
      if (evt_i.step_start) begin
        steps_d = steps_q + 1'b1;
      end
      if (!enabled_i || (evt_i.step_start && steps_q == DoneW'(CommitDoneSteps - 1))) begin
        applied_d = 1'b0;
        outcome_d = StOk;
        done      = 1'b1;
      end
    end

    // Acceptance, seen by the decision point of the next cycle
    if (arm_i) begin
      armed_d   = 1'b1;
      bank_d    = bank_i;
      frame_d   = frame_i;
      outcome_d = StPending;
    end else if (apply_i) begin
      active_d  = bank_i;
      frame_d   = frame_i;
      outcome_d = StOk;
      done      = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      applied_q <= 1'b0;
      bank_q    <= 1'b0;
      frame_q   <= '0;
      active_q  <= 1'b0;
      outcome_q <= StPending;
      steps_q   <= '0;
    end else begin
      armed_q   <= armed_d;
      applied_q <= applied_d;
      bank_q    <= bank_d;
      frame_q   <= frame_d;
      active_q  <= active_d;
      outcome_q <= outcome_d;
      steps_q   <= steps_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sched_o.armed = armed_q;
  assign sched_o.bank  = bank_q;
  assign sched_o.frame = frame_q;

  // The new bank is sealed until the swap, the old one until completion
  assign pending_o     = armed_q || applied_q;
  assign sealed_o[0]   = (armed_q && !bank_q) || (applied_q && bank_q);
  assign sealed_o[1]   = (armed_q && bank_q) || (applied_q && !bank_q);
  assign active_bank_o = active_q;

  assign status_o      = {applied_q, bank_q && pending_o, pending_o, outcome_q};
  assign frame_o       = frame_q;
  assign done_o        = done;
  assign cancel_o      = cancel;
  assign missed_o      = evt_i.missed;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(OneCommit, !(armed_q && applied_q), clk_i, rst_ni)
  `GDB_ASSERT(NoArmWhilePending, arm_i || apply_i |-> !pending_o, clk_i, rst_ni)
  `GDB_ASSERT(ArmOrApply, !(arm_i && apply_i), clk_i, rst_ni)
  `GDB_ASSERT(ArmOnlyStandby, arm_i || apply_i |-> bank_i != active_q, clk_i, rst_ni)
  `GDB_ASSERT(SealedNotActive, !sealed_o[active_q], clk_i, rst_ni)
  `GDB_ASSERT(OneOutcome, $onehot0({evt_i.swapped, evt_i.cancelled}), clk_i, rst_ni)
  `GDB_ASSERT(OutcomeOnlyArmed, evt_i.swapped || evt_i.cancelled |-> armed_q, clk_i, rst_ni)
  `GDB_ASSERT(SwapAtStepStart, evt_i.swapped |-> evt_i.step_start, clk_i, rst_ni)
  `GDB_ASSERT(DoneOrCancel, !(done && cancel), clk_i, rst_ni)
  `GDB_ASSERT(CancelOnDisable, armed_q && !enabled_i |=> !pending_o, clk_i, rst_ni)

endmodule
