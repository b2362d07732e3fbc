// -----------------------------------------------------------------------------
// gdb_bank_formal.sv : bank change and commit outcome checker harness
// -----------------------------------------------------------------------------

module gdb_bank_formal
  import gdb_pkg::*;
(
    input logic                                   clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                   desc_valid_i,
    input logic          [             6:0][31:0] desc_i,
    input logic                                   enable_i,
    input logic                                   preset_done_i,
    input logic                                   rdy_valid_i,
    input gdb_ctrn_rdy_t                          rdy_i,
    input gdb_announce_t                          announce_i,
    input logic          [ ShadowCodeW-1:0]       shadow_rdata_i,
    input logic                                   owned_i,
    input logic                                   fetch_done_i,
    input logic                                   fetch_error_i,
    input logic                                   stats_resp_i,
    input logic                                   stats_err_i,
    input logic                                   mon_busy_i,
    input logic          [OffsetFieldW-1:0]       hop_latency_i
);

  // ---------------------------------------------------------------------------
  // Enable register: ENABLED rises only while no disabled command runs
  // ---------------------------------------------------------------------------
  logic enabled_q;
  logic enable_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else begin
      enabled_q <= enable_i && (enabled_q || !enable_block);
    end
  end

  // ---------------------------------------------------------------------------
  // Command execution, commit scheduler and beamformer
  // ---------------------------------------------------------------------------
  logic exec_done;
  logic [7:0] status;
  logic [15:0] detail;
  logic [2:0] position;
  logic [3:0] length;
  gdb_role_e role;
  logic [OffsetW-1:0] offset;
  logic [1:0] bank_valid;
  logic active_bank, commit_pending, commit_late, commit_arm, commit_apply;
  logic commit_late_evt, commit_bank;
  logic [1:0] bank_sealed;
  logic [FrameW-1:0] commit_frame;
  logic refused, shadow_sec, shadow_ded;
  logic [1:0] inject_used;
  logic fetch_start, fetch_wload, fetch_side, fetch_bank;
  logic [AxiAddrW-1:0] fetch_addr;
  logic [13:0] fetch_beats;
  logic [SlotW-1:0] fetch_first;
  logic shadow_req, shadow_we, shadow_bank, own_set, own_clear;
  logic [$clog2(NumTraffic)-1:0] shadow_addr;
  logic [ShadowCodeW-1:0] shadow_wdata;
  logic [BinW-1:0] own_bin, own_upd_bin;
  gdb_tbl_wr_t exec_tbl, port_q;
  logic mon_start;
  gdb_mon_cmd_t mon_cmd;
  logic stats_snap, stats_clear, stats_restore, stats_req;
  logic [AxiAddrW-1:0] stats_addr;

  gdb_sched_t sched;
  gdb_bfm_pos_t pos;
  gdb_sched_evt_t evt;
  logic [10:0] commit_status;
  logic [FrameW-1:0] status_frame;
  logic commit_done, commit_cancel, commit_missed;

  gdb_cmd_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_valid_i    (desc_valid_i),
      .desc_i          (desc_i),
      .done_o          (exec_done),
      .status_o        (status),
      .detail_o        (detail),
      .enabled_i       (enabled_q),
      .enable_block_o  (enable_block),
      .hop_latency_i   (hop_latency_i),
      .position_o      (position),
      .length_o        (length),
      .role_o          (role),
      .offset_o        (offset),
      .bank_valid_o    (bank_valid),
      .active_bank_i   (active_bank),
      .commit_pending_i(commit_pending),
      .commit_late_i   (commit_late),
      .bank_sealed_i   (bank_sealed),
      .commit_arm_o    (commit_arm),
      .commit_apply_o  (commit_apply),
      .commit_late_o   (commit_late_evt),
      .commit_bank_o   (commit_bank),
      .commit_frame_o  (commit_frame),
      .refused_o       (refused),
      .shadow_sec_o    (shadow_sec),
      .shadow_ded_o    (shadow_ded),
      .inject_map_i    (1'b0),
      .inject_shadow_i (1'b0),
      .inject_mask_i   ('0),
      .inject_used_o   (inject_used),
      .fetch_start_o   (fetch_start),
      .fetch_wload_o   (fetch_wload),
      .fetch_side_o    (fetch_side),
      .fetch_bank_o    (fetch_bank),
      .fetch_addr_o    (fetch_addr),
      .fetch_beats_o   (fetch_beats),
      .fetch_first_o   (fetch_first),
      .fetch_done_i    (fetch_done_i),
      .fetch_error_i   (fetch_error_i),
      .fetch_slots_i   ('0),
      .shadow_req_o    (shadow_req),
      .shadow_we_o     (shadow_we),
      .shadow_bank_o   (shadow_bank),
      .shadow_addr_o   (shadow_addr),
      .shadow_wdata_o  (shadow_wdata),
      .shadow_rdata_i  (shadow_rdata_i),
      .own_bin_o       (own_bin),
      .owned_i         (owned_i),
      .own_set_o       (own_set),
      .own_clear_o     (own_clear),
      .own_upd_bin_o   (own_upd_bin),
      .tbl_o           (exec_tbl),
      .mon_start_o     (mon_start),
      .mon_cmd_o       (mon_cmd),
      .mon_busy_i      (mon_busy_i),
      .stats_snap_o    (stats_snap),
      .stats_clear_o   (stats_clear),
      .stats_restore_o (stats_restore),
      .stats_req_o     (stats_req),
      .stats_addr_o    (stats_addr),
      .stats_resp_i    (stats_resp_i),
      .stats_err_i     (stats_err_i)
  );

  gdb_cmd_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enabled_i    (enabled_q),
      .head_i       (position == '0),
      .preset_done_i(preset_done_i),
      .arm_i        (commit_arm),
      .apply_i      (commit_apply),
      .bank_i       (commit_bank),
      .frame_i      (commit_frame),
      .late_o       (commit_late),
      .pending_o    (commit_pending),
      .sealed_o     (bank_sealed),
      .active_bank_o(active_bank),
      .sched_o      (sched),
      .pos_i        (pos),
      .evt_i        (evt),
      .status_o     (commit_status),
      .frame_o      (status_frame),
      .done_o       (commit_done),
      .cancel_o     (commit_cancel),
      .missed_o     (commit_missed)
  );

  gdb_cfg_t cfg;
  logic rd_valid;
  gdb_ctrn_rd_t rd;
  logic beat_valid;
  gdb_beat_t beat;
  gdb_bfm_evt_t bfm_evt;
  gdb_ded_log_t ded_log;
  gdb_scrub_rsp_t scrub_rsp;

  always_comb begin
    cfg             = '0;
    cfg.enable      = enabled_q;
    cfg.role        = role;
    cfg.position    = position;
    cfg.length      = length;
    cfg.offset      = offset;
    cfg.active_bank = active_bank;
  end

  // Output register of the table port of gdb_cmd
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q <= '0;
    end else begin
      port_q <= exec_tbl;
    end
  end

  gdb_bfm u_bfm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .rdy_valid_i (rdy_valid_i),
      .rdy_i       (rdy_i),
      .rd_valid_o  (rd_valid),
      .rd_o        (rd),
      .rd_data_i   ('0),
      .tbl_i       (port_q),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .sched_i     (sched),
      .announce_i  (announce_i),
      .pos_o       (pos),
      .sched_evt_o (evt),
      .evt_o       (bfm_evt),
      .ded_log_o   (ded_log),
      .scrub_req_i ('0),
      .scrub_rsp_o (scrub_rsp)
  );

  // ---------------------------------------------------------------------------
  // Steps read by the beamformer
  // ---------------------------------------------------------------------------
  logic              step_start;
  logic              decide;
  logic              read_bank;
  logic [FrameW-1:0] step_frame;
  logic [ StepW-1:0] step;
  logic              step_bank_q;
  logic              prev_valid_q;
  logic              prev_bank_q;
  logic [       1:0] read_bank_q;
  logic [       1:0] read_valid_q;

  assign step_start = enabled_q && u_bfm.run_valid_q && u_bfm.run_beat_q == '0;
  assign decide     = step_start && step == '0;
  assign read_bank  = u_bfm.s0_ctx.bank;
  assign step_frame = u_bfm.run_rdy_q.tag.frame;
  assign step       = u_bfm.run_rdy_q.tag.step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_bank_q  <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_bank_q  <= 1'b0;
      read_bank_q  <= '0;
      read_valid_q <= '0;
    end else begin
      if (step_start) begin
        step_bank_q  <= read_bank;
        prev_bank_q  <= read_bank;
        prev_valid_q <= 1'b1;
      end
      if (!enabled_q) prev_valid_q <= 1'b0;
      read_bank_q  <= {read_bank_q[0], read_bank};
      read_valid_q <= {read_valid_q[0], u_bfm.run_valid_q && enabled_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Decision point as the decision-point table gives it
  // ---------------------------------------------------------------------------
  logic [FrameW-1:0] frames_ahead;
  logic head, armed_now, armed_past, announced, expect_swap, expect_cancel, expect_missed;

  logic [FrameW-1:0] arm_ahead;

  assign head = position == '0;
  assign arm_ahead = commit_frame - pos.frame;
  assign frames_ahead = sched.frame - step_frame;
  assign armed_now = sched.armed && sched.frame == step_frame;
  assign armed_past = sched.armed && frames_ahead[FrameW-1];
  assign announced     = !head && announce_i.valid &&
      announce_i.frame == step_frame[CascFrameW-1:0] - CascFrameW'(1);
  assign expect_swap = armed_now && (head || (announced && announce_i.bank == sched.bank));
  assign expect_cancel = (armed_now && !expect_swap) || armed_past;
  assign expect_missed = announced &&
      (armed_now ? announce_i.bank != sched.bank : announce_i.bank != active_bank);

  // ---------------------------------------------------------------------------
  // Commits: armed until exactly one outcome
  // ---------------------------------------------------------------------------
  logic open_q;
  logic open_bank_q;
  logic swapped_q;
  logic swap_bank_q;
  logic applied_q;
  logic past_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_bank_q   <= 1'b0;
      swapped_q     <= 1'b0;
      swap_bank_q   <= 1'b0;
      applied_q     <= 1'b0;
      past_active_q <= 1'b0;
    end else begin
      if (commit_arm) begin
        open_q      <= 1'b1;
        open_bank_q <= commit_bank;
      end else if (evt.swapped || commit_cancel) begin
        open_q <= 1'b0;
      end
      swapped_q     <= evt.swapped;
      swap_bank_q   <= sched.bank;
      applied_q     <= commit_apply;
      past_active_q <= active_bank;
    end
  end

  // Table writes of the command engine: maps, bins and loads
  logic write_bank;
  logic table_write;
  logic write_phase;

  assign write_phase = u_exec.state_q inside {4'd3, 4'd4, 4'd5, 4'd6, 4'd7, 4'd8} ||
      (u_exec.state_q == 4'd2 && u_exec.opcode == OpWload) || exec_tbl.valid || port_q.valid;

  assign table_write = (exec_tbl.valid && exec_tbl.target inside {TblMap, TblBin}) ||
      (u_exec.state_q == 4'd2 && u_exec.opcode == OpWload);
  assign write_bank = exec_tbl.valid ? exec_tbl.bank : u_exec.bank;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Descriptors come one at a time, as the ring hands them over. Step tags,
  // ready pulses, the latched announcement, presets and every response are
  // free. A preset in the cycle of a decision point is left out unless
  // PRESET_AT_DECISION is defined: the beamformer then swaps while the
  // scheduler cancels.
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (desc_valid_i) assume (u_exec.state_q == 4'd0);
    if (fetch_done_i) assume (u_exec.state_q == 4'd2);
    if (stats_resp_i) assume (u_exec.state_q == 4'd9);
`ifndef PRESET_AT_DECISION
    if (decide) assume (!preset_done_i);
`endif
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  // A step reads one bank, the weights with the maps
  BankHeldInStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enabled_q && u_bfm.run_valid_q && u_bfm.run_beat_q != '0) || read_bank == step_bank_q);

  WeightsWithMaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enabled_q && u_bfm.s2_valid_q && read_valid_q[1]) || u_bfm.s2_ctx_q.bank == read_bank_q[1]);

  // The bank changes only at step 0 of the armed frame, to the armed bank
  BankChangeAtArmedFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(step_start && prev_valid_q && read_bank != prev_bank_q) ||
      (step == '0 && sched.armed && sched.frame == step_frame && sched.bank == read_bank));

  // Outcomes at the decision point only, as the table gives them
  DecisionTable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt.swapped == (decide && expect_swap) && evt.cancelled == (decide && expect_cancel) &&
      evt.missed == (decide && expect_missed));

  // One outcome per armed commit, and the armed state held until it comes
  OutcomeOfOpenCommit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(evt.swapped || commit_cancel) || (open_q && !(evt.swapped && commit_cancel)));

  ArmedUntilOutcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q == sched.armed && (!open_q || sched.bank == open_bank_q));

  ArmWhenFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_arm || !open_q);

  // The swapped bank becomes the active bank, which changes in no other way
  SwapActivates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !swapped_q || active_bank == swap_bank_q);

  ActiveChangesAtOutcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_bank == past_active_q || swapped_q || applied_q);

  ApplyWhileDisabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_apply || !enabled_q);

  // An accepted commit is not late
  ArmNotLate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(commit_arm && pos.valid) || (!arm_ahead[FrameW-1] && arm_ahead != '0 &&
      !(head && arm_ahead == FrameW'(1) && pos.step >= StepW'(StepsPerFrame - AnnounceSteps))));

  // No table write reaches a sealed bank, or the active bank of a command
  // taken while enabled
  SealedNotWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !table_write || !bank_sealed[write_bank]);

  SealedNotWrittenPort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !port_q.valid || !bank_sealed[port_q.bank]);

  ActiveNotWritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write_phase && u_exec.cmd_enabled_q) || u_exec.bank != active_bank);

  // Supporting invariants: no commit is pending while a write runs, and a
  // command taken while disabled keeps ENABLED low
  NoCommitInWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_phase || !commit_pending);

  CommitBanks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_sched.armed_q && u_sched.applied_q) &&
      (!u_sched.armed_q || u_sched.bank_q != active_bank) &&
      (!u_sched.applied_q || u_sched.bank_q == active_bank));

  PreviousStepOnActive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !prev_valid_q || prev_bank_q == active_bank);

  NeighbourFrames :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_bfm.run_valid_q || (u_bfm.run_prev_frame_q == step_frame[CascFrameW-1:0] -
      CascFrameW'(1) && u_bfm.run_next_frame_q == step_frame + FrameW'(1)));

  DisabledCommandHoldsEnable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_exec.state_q == 4'd0 || u_exec.cmd_enabled_q || !enabled_q);

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  BankHeldSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q && u_bfm.run_valid_q && u_bfm.run_beat_q != '0 |-> $stable(
      read_bank
  ));

  SwapAtArmedFrameSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt.swapped |-> decide && sched.armed && sched.frame == step_frame ##1
      active_bank == $past(
      sched.bank
  ));

  ArmedHeldSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched.armed && !evt.swapped && !commit_cancel |=> sched.armed);

  OneOutcomeSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt.swapped || commit_cancel |-> sched.armed && !(evt.swapped && commit_cancel) ##1
      !sched.armed && !evt.swapped && !commit_cancel);

  SealedSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_tbl.valid |-> !bank_sealed[exec_tbl.bank]);

  PortSealedSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_q.valid |-> !bank_sealed[port_q.bank]);

`endif

  // Outputs outside the checks
  logic unused_out;
  assign unused_out = ^{exec_done, status, detail, bank_valid, commit_late_evt, refused,
                        shadow_sec, shadow_ded, inject_used, fetch_start, fetch_wload,
                        fetch_side, fetch_bank, fetch_addr, fetch_beats, fetch_first, shadow_req,
                        shadow_we, shadow_bank, shadow_addr, shadow_wdata, own_bin, own_set,
                        own_clear, own_upd_bin, mon_start, mon_cmd, stats_snap, stats_clear,
                        stats_restore, stats_req, stats_addr, commit_status, status_frame,
                        commit_done, commit_missed, rd_valid, rd, beat_valid, beat, bfm_evt,
                        ded_log, scrub_rsp, commit_pending, pos, rdy_i};

endmodule
