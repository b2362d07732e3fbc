// -----------------------------------------------------------------------------
// gdb_cmd_cal.sv : calibration adoption requests and status
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_cal
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enabled_i,

    // CAL_ADOPT write and CAL_FRAME
    input logic              adopt_i,
    input logic              next_i,
    input logic [FrameW-1:0] frame_i,

    // Ingress decision
    output gdb_cal_req_t req_o,
    input  gdb_cal_evt_t evt_i,

    // Set bit of the fine delay output
    input logic fdly_valid_i,
    input logic fdly_cal_i,

    output gdb_cal_status_t status_o,
    output logic            done_o,
    output logic            error_o
);

  logic        pending_q;
  logic        in_flight_q;
  logic        enabled_q;
  gdb_status_e code_q;
  logic        resolved;
  logic        pending;
  logic        in_flight;
  logic        busy;
  logic        refuse;
  logic        new_set_seen;

  // The ingress decides a cycle before its outcome arrives here, so a write
  // in the outcome cycle is judged on the state after that decision. A write
  // can follow the disable that cancels a pending adoption by one cycle.
  assign resolved = evt_i.adopted || evt_i.late || evt_i.cancelled;
  assign pending = (pending_q || evt_i.accepted) && !resolved;
  assign in_flight = enabled_i && (in_flight_q || (evt_i.adopted && enabled_q));
  assign busy = pending || in_flight;
  assign refuse = adopt_i && busy;
  assign new_set_seen = fdly_valid_i && (fdly_cal_i == evt_i.set);

  assign req_o.valid = adopt_i && !busy;
  assign req_o.next = next_i;
  assign req_o.frame = frame_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      in_flight_q <= 1'b0;
      enabled_q   <= 1'b0;
      code_q      <= StPending;
    end else begin
      enabled_q <= enabled_i;

      pending_q <= pending;

      // The old fine delays stay in use until the first sample of the new set.
      // The outcome comes a cycle after the decision, so an adoption at once
      // is told apart by ENABLED in that cycle, even where ENABLED has risen.
      if (!enabled_i) begin
        in_flight_q <= 1'b0;
      end else if (evt_i.adopted && enabled_q) begin
        in_flight_q <= 1'b1;
      end else if (new_set_seen) begin
        in_flight_q <= 1'b0;
      end

      // A refusal is the latest event of its cycle, so it wins over an outcome
      if (refuse) begin
        code_q <= StCalBusy;
      end else if (evt_i.accepted) begin
        code_q <= StPending;
      end else if (evt_i.adopted) begin
        code_q <= StOk;
      end else if (evt_i.late) begin
        code_q <= StLate;
      end else if (evt_i.cancelled) begin
        code_q <= StCancelled;
      end
    end
  end

  assign status_o.in_flight = in_flight;
  assign status_o.set       = evt_i.set;
  assign status_o.pending   = pending;
  assign status_o.code      = code_q;
  assign done_o             = evt_i.adopted;
  assign error_o            = evt_i.late || evt_i.cancelled || refuse;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(RequestPastPendingOnOutcome, req_o.valid && pending_q |-> resolved, clk_i, rst_ni)
  `GDB_ASSERT(RequestNotInFlight, req_o.valid |-> !in_flight_q || !enabled_i, clk_i, rst_ni)
  `GDB_ASSERT(OneOutcome, $onehot0({evt_i.accepted, evt_i.adopted, evt_i.late, evt_i.cancelled}),
              clk_i, rst_ni)
  `GDB_ASSERT(AcceptOnlyIdle, evt_i.accepted |-> !pending_q, clk_i, rst_ni)
  `GDB_ASSERT(SetOnlyOnAdopt, evt_i.set != $past(evt_i.set) |-> evt_i.adopted, clk_i, rst_ni)
  `GDB_ASSERT(InFlightOnlyEnabled, in_flight_q && !enabled_i |=> !in_flight_q, clk_i, rst_ni)

endmodule
