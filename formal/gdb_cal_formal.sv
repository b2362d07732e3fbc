// -----------------------------------------------------------------------------
// gdb_cal_formal.sv : calibration adoption checker harness
// -----------------------------------------------------------------------------

module gdb_cal_formal
  import gdb_pkg::*;
(
    input logic                                      clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                      enabled_i,
    input logic                                      preset_arm_i,
    input logic        [ FrameW-1:0]                 preset_frame_i,
    input logic        [NumElem-1:0]                 lane_en_i,
    input gdb_cplx16_t [NumElem-1:0]                 gain_i,
    input logic        [NumElem-1:0][    DelayW-1:0] delay_i,
    input logic                                      adopt_i,
    input logic                                      next_i,
    input logic        [ FrameW-1:0]                 cal_frame_i,
    input logic        [NumElem-1:0]                 elem_tvalid_i,
    input logic        [NumElem-1:0][ElemTdataW-1:0] elem_tdata_i,
    input logic        [NumElem-1:0]                 elem_tuser_i,
    input logic                                      fdly_valid_i,
    input logic                                      fdly_cal_i
);

  localparam gdb_cplx16_t GainOne = '{q: '0, i: IngW'(16'h4000)};

  // ---------------------------------------------------------------------------
  // Calibration requests and status, as in gdb_cmd
  // ---------------------------------------------------------------------------
  gdb_cal_req_t    cal_req;
  gdb_cal_evt_t    cal_evt;
  gdb_cal_status_t status;
  logic            cal_done;
  logic            cal_error;

  gdb_cmd_cal u_cal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enabled_i   (enabled_i),
      .adopt_i     (adopt_i),
      .next_i      (next_i),
      .frame_i     (cal_frame_i),
      .req_o       (cal_req),
      .evt_i       (cal_evt),
      .fdly_valid_i(fdly_valid_i),
      .fdly_cal_i  (fdly_cal_i),
      .status_o    (status),
      .done_o      (cal_done),
      .error_o     (cal_error)
  );

  // ---------------------------------------------------------------------------
  // Ingress, as in gdb_top
  // ---------------------------------------------------------------------------
  gdb_cfg_t                   cfg;
  logic         [NumElem-1:0] elem_tready;
  logic                       vec_valid;
  gdb_vec_t                   vec;
  logic                       acquired;
  logic         [ FrameW-1:0] frame_count;
  logic                       preset_done;
  gdb_ing_evt_t               ing_evt;

  always_comb begin
    cfg              = '0;
    cfg.enable       = enabled_i;
    cfg.lane_en      = lane_en_i;
    cfg.gain         = gain_i;
    cfg.delay        = delay_i;
    cfg.preset_valid = preset_arm_i;
    cfg.preset_frame = preset_frame_i;
  end

  gdb_ingress u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .cal_req_i    (cal_req),
      .elem_tvalid_i(elem_tvalid_i),
      .elem_tready_o(elem_tready),
      .elem_tdata_i (elem_tdata_i),
      .elem_tuser_i (elem_tuser_i),
      .vec_valid_o  (vec_valid),
      .vec_o        (vec),
      .acquired_o   (acquired),
      .frame_o      (frame_count),
      .preset_done_o(preset_done),
      .cal_o        (cal_evt),
      .evt_o        (ing_evt)
  );

  // ---------------------------------------------------------------------------
  // Frame numbering
  // ---------------------------------------------------------------------------
  // A frame start is the strobe that starts an acquisition or any later strobe
  // of it. The harness takes it from the ingress, and everything it implies
  // comes from the interface rules.
  logic              frame_start;
  logic [FrameW-1:0] new_frame;
  logic [FrameW-1:0] count_q;
  logic              numbered_q;

  assign frame_start = u_ingress.frame_start;
  assign new_frame   = preset_arm_i ? preset_frame_i : numbered_q ? count_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      numbered_q <= 1'b0;
    end else if (frame_start) begin
      count_q    <= new_frame;
      numbered_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Adoption rules of the interface
  // ---------------------------------------------------------------------------
  // A write in the cycle of a frame start is judged after it, against the
  // number of the frame that starts. The order of the two is not given by the
  // rules, and this is the order in which no frame start sees the write.
  logic              pending_q;
  logic              pending_next_q;
  logic [FrameW-1:0] pending_frame_q;
  logic              set_q;
  logic              in_flight_q;
  logic              enabled_q;

  logic              in_flight;
  logic              busy;
  logic              write_refused;
  logic              write_at_once;
  logic              write_late;
  logic              write_accept;
  logic [FrameW-1:0] write_frame;
  logic [FrameW-1:0] write_ahead;
  logic [FrameW-1:0] pending_ahead;
  logic              start_cancel;
  logic              start_adopt;
  logic              start_late;
  logic              disable_cancel;
  logic              adopt;
  logic              new_set_seen;

  assign in_flight = in_flight_q && enabled_i;
  assign busy = pending_q || in_flight;
  assign write_refused = adopt_i && busy;
  assign write_at_once = adopt_i && !busy && !enabled_i;

  assign write_frame = frame_start ? new_frame : count_q;
  assign write_ahead = cal_frame_i - write_frame;
  assign write_late = adopt_i && !busy && enabled_i && !next_i && (acquired || frame_start) &&
      (write_ahead[FrameW-1] || write_ahead == '0);
  assign write_accept = adopt_i && !busy && enabled_i && !write_late;

  assign pending_ahead = pending_frame_q - new_frame;
  assign start_cancel = pending_q && frame_start && preset_arm_i;
  assign start_adopt = pending_q && frame_start && !preset_arm_i &&
      (pending_next_q || new_frame == pending_frame_q);
  assign start_late = pending_q && frame_start && !preset_arm_i && !start_adopt &&
      pending_ahead[FrameW-1];
  assign disable_cancel = pending_q && !enabled_i;

  assign adopt = write_at_once || start_adopt;
  assign new_set_seen = fdly_valid_i && fdly_cal_i == set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_next_q  <= 1'b0;
      pending_frame_q <= '0;
      set_q           <= 1'b0;
      in_flight_q     <= 1'b0;
      enabled_q       <= 1'b0;
    end else begin
      enabled_q <= enabled_i;

      if (write_accept) begin
        pending_q       <= 1'b1;
        pending_next_q  <= next_i;
        pending_frame_q <= cal_frame_i;
      end else if (start_cancel || start_adopt || start_late || disable_cancel) begin
        pending_q <= 1'b0;
      end

      if (adopt) set_q <= !set_q;

      if (!enabled_i) begin
        in_flight_q <= 1'b0;
      end else if (adopt) begin
        in_flight_q <= 1'b1;
      end else if (new_set_seen) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected outcomes and CAL_STATUS code
  // ---------------------------------------------------------------------------
  // Outcome pulses and CAL_DONE come the cycle after the decision, a CAL_BUSY
  // refusal raises CAL_ERROR in the cycle of its write, and the code shows a
  // refusal one cycle and an outcome two cycles after the decision. An outcome
  // decided with a refusal replaces it.
  logic        accepted_q;
  logic        adopted_q;
  logic        late_q;
  logic        cancelled_q;
  logic        refused_q;
  logic        start_q;
  logic        next_start_q;
  logic        preset_start_q;
  gdb_status_e code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= 1'b0;
      adopted_q      <= 1'b0;
      late_q         <= 1'b0;
      cancelled_q    <= 1'b0;
      refused_q      <= 1'b0;
      start_q        <= 1'b0;
      next_start_q   <= 1'b0;
      preset_start_q <= 1'b0;
      code_q         <= StPending;
    end else begin
      accepted_q     <= write_accept;
      adopted_q      <= adopt;
      late_q         <= write_late || start_late;
      cancelled_q    <= start_cancel || disable_cancel;
      refused_q      <= write_refused;
      start_q        <= frame_start || disable_cancel;
      next_start_q   <= frame_start && pending_q && pending_next_q;
      preset_start_q <= frame_start && preset_arm_i;

      if (write_refused) begin
        code_q <= StCalBusy;
      end else if (accepted_q) begin
        code_q <= StPending;
      end else if (adopted_q) begin
        code_q <= StOk;
      end else if (late_q) begin
        code_q <= StLate;
      end else if (cancelled_q) begin
        code_q <= StCancelled;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Observed values of the previous cycle
  // ---------------------------------------------------------------------------
  gdb_cplx16_t     [NumElem-1:0]             standby_gain_q;
  logic            [NumElem-1:0][DelayW-1:0] standby_delay_q;
  gdb_cplx16_t     [NumElem-1:0]             active_gain_q;
  logic            [NumElem-1:0][DelayW-1:0] active_delay_q;
  gdb_cal_status_t                           status_q;
  logic                                      issued_q;
  logic                                      out_of_reset_q;

  // Copies of data only, taken in reset as well
  always_ff @(posedge clk_i) begin
    standby_gain_q  <= gain_i;
    standby_delay_q <= delay_i;
    active_gain_q   <= u_ingress.gain_q;
    active_delay_q  <= u_ingress.delay_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= '0;
      issued_q       <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      status_q       <= status;
      issued_q       <= u_ingress.issue;
      out_of_reset_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // ENABLED clears only by a CTRL write, and the register port applies at most
  // one write in two cycles, so no CAL_ADOPT write lands in the first cycle
  // with ENABLED low. The new set reaches the fine delay output many cycles
  // after an adoption, never in the next cycle.
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (enabled_q && !enabled_i) assume (!adopt_i);
    if (adopted_q) assume (!fdly_valid_i);
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  // The active set changes only at an adoption, to the standby set of its
  // decision cycle, and the set bit toggles once per adoption
  ActiveFromStandby :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ingress.gain_q == (adopted_q ? standby_gain_q : active_gain_q) &&
      u_ingress.delay_q == (adopted_q ? standby_delay_q : active_delay_q));

  AdoptionDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_evt.adopted == adopted_q && cal_done == adopted_q);

  SetBitPerAdoption :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.set == set_q);

  SetInTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issued_q || u_ingress.vtag_q.cal == set_q);

  ResetValues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset_q || (u_ingress.gain_q == {NumElem{GainOne}} && u_ingress.delay_q == '0 &&
      status == '0));

  // At most one adoption is pending
  PendingAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.pending == pending_q);

  AcceptOnlyWhenFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cal_evt.accepted || (accepted_q && !status_q.pending && !status_q.in_flight));

  // A CAL_ADOPT write while pending or in flight is refused, and it changes
  // nothing
  InFlightAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.in_flight == in_flight);

  BusyRefused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(adopt_i && (status.pending || status.in_flight)) || (!cal_req.valid && cal_error));

  BusyCode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refused_q || status.code == StCalBusy);

  BusyChangesNothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !refused_q || start_q || (!cal_evt.accepted && !cal_evt.adopted && !cal_evt.late &&
      !cal_evt.cancelled && status.pending == status_q.pending && status.set == status_q.set));

  // A named frame already past ends LATE and is never adopted
  LateAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_evt.late == late_q && (!late_q || (!cal_evt.adopted && !status.pending)));

  // Preset and disable cancel a pending adoption, and reset removes it
  CancelAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_evt.cancelled == cancelled_q && (!cancelled_q || !status.pending));

  PresetCancels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(preset_start_q && status_q.pending) || (cal_evt.cancelled && !cal_evt.adopted));

  // A NEXT adoption is taken at the first frame start
  NextAtFirstStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !next_start_q || (cal_evt.adopted || preset_start_q));

  // Outcome pulses, interrupts, code and frame count
  AcceptedAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cal_evt.accepted == accepted_q);

  ErrorAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_error == (write_refused || late_q || cancelled_q));

  CodeAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status.code == code_q);

  FrameCountAsRules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_count == count_q);

  // Supporting invariants on the state behind the status
  RulesState :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pending_q && in_flight_q) && (!pending_q || enabled_q) && (!in_flight_q || enabled_q));

  IngressState :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ingress.pending_q == pending_q && u_ingress.enabled_q == enabled_q &&
      u_ingress.numbered_q == numbered_q &&
      (u_ingress.state_q == gdb_ingress_pkg::IngIdle || enabled_q) &&
      (!pending_q || (u_ingress.pending_next_q == pending_next_q &&
      (pending_next_q || u_ingress.pending_frame_q == pending_frame_q))));

  CommandState :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_cal.enabled_q == enabled_q && u_cal.pending_q == status_q.pending &&
      u_cal.in_flight_q == (in_flight_q && !adopted_q));

`ifdef FORMAL

  // ---------------------------------------------------------------------------
  // Reachable outcomes
  // ---------------------------------------------------------------------------
  AdoptNextCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_q && next_start_q);

  AdoptNamedCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_q && start_q && !next_start_q);

  AdoptAtOnceCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopted_q && !start_q && set_q);

  LateWriteCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_q && !start_q);

  LateAtStartCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_q && start_q);

  PresetCancelCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancelled_q && preset_start_q);

  DisableCancelCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cancelled_q && !preset_start_q);

  BusyInFlightCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused_q && !status_q.pending);

  InFlightEndCover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_q.in_flight && !status.in_flight && enabled_i);

`else

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  ActiveHeldSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !adopt |=> $stable(
      u_ingress.gain_q
  ) && $stable(
      u_ingress.delay_q
  ) && $stable(
      status.set
  ));

  AdoptCopiesSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adopt |=> cal_done && u_ingress.gain_q == $past(
      gain_i
  ) && u_ingress.delay_q == $past(
      delay_i
  ) && status.set != $past(
      status.set
  ));

  SetInTagSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ingress.issue |=> u_ingress.vtag_q.cal == status.set);

  OnePendingSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status.pending |-> !cal_req.valid ##1 !cal_evt.accepted);

  BusyRefusedSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adopt_i && (status.pending || status.in_flight) |-> cal_error && !cal_req.valid ##1
      status.code == StCalBusy);

  LateSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_late |=> cal_evt.late && !cal_evt.adopted && !status.pending ##1
      (status.code == StLate || refused_q));

  PendingLateSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_late |=> cal_evt.late && !cal_evt.adopted && !status.pending);

  CancelSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status.pending && (!enabled_i || (frame_start && preset_arm_i)) |=> cal_evt.cancelled &&
      !status.pending ##1 (status.code == StCancelled || refused_q));

  ResetClearsSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_of_reset_q |-> !status.pending && !status.set && status.code == StPending);

  NextProgressSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status.pending && pending_next_q && frame_start && !preset_arm_i |=> cal_evt.adopted ##1
      (status.code == StOk || refused_q));

  NextWaitsSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status.pending && pending_next_q && enabled_i && !frame_start |=> status.pending);

`endif

  // Outputs outside the checks
  logic unused_out;
  assign unused_out = ^{elem_tready, vec_valid, vec, preset_done, ing_evt, status_q.code};

endmodule
