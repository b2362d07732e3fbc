// -----------------------------------------------------------------------------
// gdb_bfm.sv : two-pipe beamformer
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_bfm
  import gdb_pkg::*;
  import gdb_bfm_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // Only enable, position, offset and the active bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_cfg_t       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           rdy_valid_i,
    input  gdb_ctrn_rdy_t  rdy_i,
    output logic           rd_valid_o,
    output gdb_ctrn_rd_t   rd_o,
    input  gdb_ctrn_data_t rd_data_i,
    input  gdb_tbl_wr_t    tbl_i,
    output logic           beat_valid_o,
    output gdb_beat_t      beat_o,
    input  gdb_sched_t     sched_i,
    input  gdb_announce_t  announce_i,
    output gdb_bfm_pos_t   pos_o,
    output gdb_sched_evt_t sched_evt_o,
    output gdb_bfm_evt_t   evt_o,
    output gdb_ded_log_t   ded_log_o,
    input  gdb_scrub_req_t scrub_req_i,
    output gdb_scrub_rsp_t scrub_rsp_o
);

  localparam int unsigned DotLat = 5;
  localparam int unsigned PipeDepth = 5 + DotLat;

  logic enable;
  assign enable = cfg_i.enable;

  // A disable drops the step in flight. Every stage valid clears with it, the
  // dot products included, so no beat of the step leaves after the enable
  // returns.
  logic flush;
  assign flush = !enable;

  // ---------------------------------------------------------------------------
  // Step start: offset cycles after the ready pulse
  // ---------------------------------------------------------------------------
  logic pend_valid_d, pend_valid_q;
  logic [OffsetW-1:0] pend_cnt_d, pend_cnt_q;
  gdb_ctrn_rdy_t pend_d, pend_q;
  logic start;
  gdb_ctrn_rdy_t start_rdy;

  assign start = (enable && rdy_valid_i && cfg_i.offset == '0) ||
                 (pend_valid_q && pend_cnt_q == OffsetW'(1'b1));
  assign start_rdy = pend_valid_q ? pend_q : rdy_i;

  always_comb begin
    pend_valid_d = pend_valid_q;
    pend_cnt_d   = pend_cnt_q - OffsetW'(pend_valid_q);
    pend_d       = pend_q;
    if (!enable) begin
      pend_valid_d = 1'b0;
    end else begin
      if (pend_valid_q && pend_cnt_q == OffsetW'(1'b1)) begin
        pend_valid_d = 1'b0;
      end
      if (rdy_valid_i && cfg_i.offset != '0) begin
        pend_valid_d = 1'b1;
        pend_cnt_d   = cfg_i.offset;
        pend_d       = rdy_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_cnt_q   <= '0;
      pend_q       <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      pend_cnt_q   <= pend_cnt_d;
      pend_q       <= pend_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot sequencer, stage 0
  // ---------------------------------------------------------------------------
  logic run_valid_d, run_valid_q;
  logic [BeatW-1:0] run_beat_d, run_beat_q;
  gdb_ctrn_rdy_t run_rdy_d, run_rdy_q;
  logic run_bank_q;
  logic run_last;
  gdb_bfm_ctx_t s0_ctx;

  assign run_last = run_valid_q && (run_beat_q == BeatW'(NumBeats - 1));

  always_comb begin
    run_valid_d = run_valid_q;
    run_beat_d  = run_beat_q + BeatW'(run_valid_q);
    run_rdy_d   = run_rdy_q;
    if (!enable) begin
      run_valid_d = 1'b0;
      run_beat_d  = '0;
    end else begin
      if (run_last) begin
        run_valid_d = 1'b0;
        run_beat_d  = '0;
      end
      if (start) begin
        run_valid_d = 1'b1;
        run_beat_d  = '0;
        run_rdy_d   = start_rdy;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_beat_q  <= '0;
    end else begin
      run_valid_q <= run_valid_d;
      run_beat_q  <= run_beat_d;
    end
  end

  // Neighbour frame numbers are taken with the step, so the decision point
  // compares registers only
  logic [FrameW-1:0] run_next_frame_q;
  logic [CascFrameW-1:0] run_prev_frame_q;
  logic step_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_rdy_q        <= '0;
      run_next_frame_q <= '0;
      run_prev_frame_q <= '0;
      run_bank_q       <= 1'b0;
    end else begin
      run_rdy_q <= run_rdy_d;
      if (start) begin
        run_next_frame_q <= start_rdy.tag.frame + 1'b1;
        run_prev_frame_q <= start_rdy.tag.frame[CascFrameW-1:0] - 1'b1;
      end
      if (run_valid_q && run_beat_q == '0) begin
        run_bank_q <= step_bank;
      end
    end
  end

  // The bank is taken at the step's first read and held for the step
  assign s0_ctx.cal   = run_rdy_q.tag.cal;
  assign s0_ctx.start = run_rdy_q.tag.start;
  assign s0_ctx.frame = run_rdy_q.tag.frame[CascFrameW-1:0];
  assign s0_ctx.step  = run_rdy_q.tag.step;
  assign s0_ctx.beat  = run_beat_q;
  assign s0_ctx.bank  = (run_beat_q == '0) ? step_bank : run_bank_q;
  assign s0_ctx.half  = run_rdy_q.half;

  // ---------------------------------------------------------------------------
  // Commit scheduler: decision point, announcement and degraded state
  // ---------------------------------------------------------------------------
  logic head;
  logic step_start, decide;
  logic pos_valid_q;
  logic armed_now, armed_past, announced, announce_agrees;
  logic swap, cancel, missed;
  logic degraded_d, degraded_q;
  logic [FrameW-1:0] frame_ahead;
  gdb_sched_evt_t sched_evt;

  assign head = (cfg_i.position == '0);
  assign step_start = enable && run_valid_q && run_beat_q == '0;
  assign decide = step_start && run_rdy_q.tag.step == '0;

  // Frames compare as 32-bit serial numbers
  assign frame_ahead = sched_i.frame - run_rdy_q.tag.frame;
  assign armed_now = sched_i.armed && sched_i.frame == run_rdy_q.tag.frame;
  assign armed_past = sched_i.armed && frame_ahead[FrameW-1];

  // The head decides alone, every other tile follows the latched announcement
  assign announced = !head && announce_i.valid && announce_i.frame == run_prev_frame_q;
  assign announce_agrees = announce_i.bank == sched_i.bank;

  assign swap = decide && armed_now && (head || (announced && announce_agrees));
  assign cancel = decide && ((armed_now && !swap) || armed_past);
  assign missed = decide && announced &&
                  (armed_now ? !announce_agrees : announce_i.bank != cfg_i.active_bank);

  assign step_bank = swap ? sched_i.bank : cfg_i.active_bank;

  always_comb begin
    degraded_d = degraded_q;
    if (!enable) begin
      degraded_d = 1'b0;
    end else if (missed) begin
      degraded_d = 1'b1;
    end else if (decide && announced && announce_i.bank == step_bank) begin
      degraded_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degraded_q  <= 1'b0;
      pos_valid_q <= 1'b0;
    end else begin
      degraded_q  <= degraded_d;
      pos_valid_q <= enable && (pos_valid_q || start);
    end
  end

  assign sched_evt.step_start = step_start;
  assign sched_evt.swapped    = swap;
  assign sched_evt.cancelled  = cancel;
  assign sched_evt.missed     = missed;

  assign sched_evt_o          = sched_evt;
  assign pos_o.valid          = pos_valid_q;
  assign pos_o.frame          = run_rdy_q.tag.frame;
  assign pos_o.step           = run_rdy_q.tag.step;

  // An armed head announces on every beat of the last steps of frame F - 1
  logic s0_swap;
  logic [PipeDepth-1:0] swap_pipe_q, swap_bank_pipe_q, degraded_pipe_q;

  assign s0_swap = run_valid_q && head && sched_i.armed &&
                   run_rdy_q.tag.step >= StepW'(AnnounceFirstStep) &&
                   run_next_frame_q == sched_i.frame;

  // Flags travel beside the context down to the beat output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_pipe_q      <= '0;
      swap_bank_pipe_q <= '0;
      degraded_pipe_q  <= '0;
    end else begin
      swap_pipe_q      <= {swap_pipe_q[PipeDepth-2:0], s0_swap};
      swap_bank_pipe_q <= {swap_bank_pipe_q[PipeDepth-2:0], s0_swap && sched_i.bank};
      degraded_pipe_q  <= {degraded_pipe_q[PipeDepth-2:0], degraded_d};
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0][MapCodeW-1:0] map_code;
  logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] wgt_code;
  logic s2_valid_q;
  gdb_bfm_ctx_t s2_ctx_q;
  logic [NumPipes-1:0] s2_active_q;

  gdb_bfm_tables u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl_i      (tbl_i),
      .map_re_i   (run_valid_q),
      .map_bank_i (s0_ctx.bank),
      .map_addr_i (run_beat_q[WordAddrW-1:0]),
      .map_rdata_o(map_code),
      .wgt_re_i   (s2_active_q & {NumPipes{s2_valid_q}}),
      .wgt_bank_i (s2_ctx_q.bank),
      .wgt_addr_i (s2_ctx_q.beat[WordAddrW-1:0]),
      .wgt_rdata_o(wgt_code),
      .scrub_req_i(scrub_req_i),
      .scrub_rsp_o(scrub_rsp_o)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: map decode
  // ---------------------------------------------------------------------------
  logic s1_valid_q;
  gdb_bfm_ctx_t s1_ctx_q;
  gdb_map_word_t [NumPipes-1:0] map_dec_word;
  gdb_map_t [NumPipes-1:0] map_dec;
  logic [NumPipes-1:0] map_sec, map_ded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= run_valid_q && enable;
      s1_ctx_q   <= s0_ctx;
    end
  end

  for (genvar q = 0; q < NumPipes; q++) begin : g_map_dec
    gdb_secded_dec #(
        .DataW(MapDataW)
    ) u_dec (
        .code_i(map_code[q]),
        .data_o(map_dec_word[q]),
        .sec_o (map_sec[q]),
        .ded_o (map_ded[q])
    );
  end

  for (genvar q = 0; q < NumPipes; q++) begin : g_map_unpack
    assign map_dec[q] = map_unpack(map_dec_word[q]);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: corner-turn and weight reads
  // ---------------------------------------------------------------------------
  gdb_map_t [NumPipes-1:0] s2_map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_ctx_q    <= '0;
      s2_active_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && enable;
      s2_ctx_q   <= s1_ctx_q;
      for (int unsigned q = 0; q < NumPipes; q++) begin
        s2_active_q[q] <= map_dec[q].valid && !map_ded[q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumPipes; q++) begin
      s2_map_q[q] <= map_dec[q];
      s2_map_q[q].valid <= map_dec[q].valid && !map_ded[q];
    end
  end

  assign rd_valid_o = s2_valid_q;
  assign rd_o.half  = s2_ctx_q.half;
  always_comb begin
    for (int unsigned q = 0; q < NumPipes; q++) begin
      rd_o.sub[q] = s2_map_q[q].user_sub;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: weight decode, inactive and uncorrectable weights give zero
  // ---------------------------------------------------------------------------
  logic s3_valid_q;
  gdb_bfm_ctx_t s3_ctx_q;
  gdb_map_t [NumPipes-1:0] s3_map_q;
  logic [NumPipes-1:0] s3_active_q;
  gdb_cplx16_t [NumPipes-1:0][NumElem-1:0] wgt_dec;
  logic [NumPipes-1:0][NumElem-1:0] wgt_sec, wgt_ded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_ctx_q    <= '0;
      s3_active_q <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q && enable;
      s3_ctx_q    <= s2_ctx_q;
      s3_active_q <= s2_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_map_q <= s2_map_q;
  end

  for (genvar q = 0; q < NumPipes; q++) begin : g_wgt_pipe
    for (genvar e = 0; e < NumElem; e++) begin : g_wgt_dec
      gdb_secded_dec #(
          .DataW(WgtDataW)
      ) u_dec (
          .code_i(wgt_code[q][e]),
          .data_o(wgt_dec[q][e]),
          .sec_o (wgt_sec[q][e]),
          .ded_o (wgt_ded[q][e])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: weights and corner-turn data registered
  // ---------------------------------------------------------------------------
  logic s4_valid_q;
  gdb_bfm_ctx_t s4_ctx_q;
  gdb_map_t [NumPipes-1:0] s4_map_q;
  gdb_cplx16_t [NumPipes-1:0][NumElem-1:0] s4_wgt_q;
  logic [NumPipes-1:0] wgt_live;

  assign wgt_live = s3_active_q & {NumPipes{s3_valid_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_ctx_q   <= '0;
    end else begin
      s4_valid_q <= s3_valid_q && enable;
      s4_ctx_q   <= s3_ctx_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_map_q <= s3_map_q;
    for (int unsigned q = 0; q < NumPipes; q++) begin
      for (int unsigned e = 0; e < NumElem; e++) begin
        s4_wgt_q[q][e] <= (wgt_live[q] && !wgt_ded[q][e]) ? wgt_dec[q][e] : '0;
      end
    end
  end

  // Corner-turn data arrives CtrnRdLat cycles after the stage 2 request
  logic s5_valid_q;
  gdb_bfm_ctx_t s5_ctx_q;
  gdb_map_t [NumPipes-1:0] s5_map_q;
  gdb_cplx16_t [NumPipes-1:0][NumElem-1:0] s5_wgt_q;
  gdb_ctrn_data_t s5_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_ctx_q   <= '0;
    end else begin
      s5_valid_q <= s4_valid_q && enable;
      s5_ctx_q   <= s4_ctx_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_map_q <= s4_map_q;
    s5_wgt_q <= s4_wgt_q;
    s5_x_q   <= rd_data_i;
  end

  // ---------------------------------------------------------------------------
  // Dot products
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] dot_valid;
  gdb_cplx24_t [NumPipes-1:0] dot_z;
  logic [NumPipes-1:0][1:0] dot_sat;

  for (genvar q = 0; q < NumPipes; q++) begin : g_dot
    gdb_bfm_dot u_dot (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .valid_i(s5_valid_q && enable),
        .x_i    (s5_x_q[q]),
        .w_i    (s5_wgt_q[q]),
        .valid_o(dot_valid[q]),
        .z_o    (dot_z[q]),
        .sat_o  (dot_sat[q])
    );
  end

  // Context delay matching the dot product
  gdb_bfm_ctx_t [DotLat-1:0] dly_ctx_q;
  gdb_map_t [DotLat-1:0][NumPipes-1:0] dly_map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dly_ctx_q <= '0;
    end else begin
      dly_ctx_q[0] <= s5_ctx_q;
      for (int unsigned d = 1; d < DotLat; d++) begin
        dly_ctx_q[d] <= dly_ctx_q[d-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    dly_map_q[0] <= s5_map_q;
    for (int unsigned d = 1; d < DotLat; d++) begin
      dly_map_q[d] <= dly_map_q[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler tag bits
  // ---------------------------------------------------------------------------
  logic sched_swap;
  logic sched_swap_bank;
  logic sched_degraded;

  assign sched_swap      = swap_pipe_q[PipeDepth-1];
  assign sched_swap_bank = swap_bank_pipe_q[PipeDepth-1];
  assign sched_degraded  = degraded_pipe_q[PipeDepth-1];

  // ---------------------------------------------------------------------------
  // Beat output
  // ---------------------------------------------------------------------------
  // The half is spent at the corner-turn read
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_bfm_ctx_t out_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_ctx              = dly_ctx_q[DotLat-1];

  assign beat_valid_o         = dot_valid[0] && enable;
  assign beat_o.start         = out_ctx.start;
  assign beat_o.tag.cal       = out_ctx.cal;
  assign beat_o.tag.degraded  = sched_degraded;
  assign beat_o.tag.swap_bank = sched_swap_bank;
  assign beat_o.tag.swap      = sched_swap;
  assign beat_o.tag.bank      = out_ctx.bank;
  assign beat_o.tag.beat      = out_ctx.beat;
  assign beat_o.tag.step      = out_ctx.step;
  assign beat_o.tag.frame     = out_ctx.frame;
  assign beat_o.map           = dly_map_q[DotLat-1];
  assign beat_o.data          = dot_z;

  // ---------------------------------------------------------------------------
  // Events and the uncorrectable error log
  // ---------------------------------------------------------------------------
  logic [NumPipes-1:0] map_sec_live, map_ded_live;
  logic [NumPipes-1:0][NumElem-1:0] wgt_sec_live, wgt_ded_live;
  gdb_bfm_evt_t evt_d, evt_q;
  gdb_ded_log_t log_d, log_q;

  assign map_sec_live = map_sec & {NumPipes{s1_valid_q}};
  assign map_ded_live = map_ded & {NumPipes{s1_valid_q}};

  always_comb begin
    for (int unsigned q = 0; q < NumPipes; q++) begin
      wgt_sec_live[q] = wgt_sec[q] & {NumElem{wgt_live[q]}};
      wgt_ded_live[q] = wgt_ded[q] & {NumElem{wgt_live[q]}};
    end
  end

  always_comb begin
    evt_d = '0;
    evt_d.sat = 3'(dot_sat[0]) + 3'(dot_sat[1]);
    if (!dot_valid[0]) evt_d.sat = '0;
    evt_d.map_sec = 2'(unsigned'($countones(map_sec_live)));
    evt_d.map_ded = 2'(unsigned'($countones(map_ded_live)));
    evt_d.wgt_sec = 6'(unsigned'($countones(wgt_sec_live)));
    evt_d.wgt_ded = 6'(unsigned'($countones(wgt_ded_live)));
  end

  // First error of the cycle: maps before weights, pipe 0 first, low element first
  always_comb begin
    log_d = '0;
    for (int unsigned q = 0; q < NumPipes; q++) begin
      if (!log_d.valid && map_ded_live[q]) begin
        log_d.valid  = 1'b1;
        log_d.is_map = 1'b1;
        log_d.bank   = s1_ctx_q.bank;
        log_d.slot   = {s1_ctx_q.beat, 1'(q)};
        log_d.elem   = '0;
      end
    end
    for (int unsigned q = 0; q < NumPipes; q++) begin
      for (int unsigned e = 0; e < NumElem; e++) begin
        if (!log_d.valid && wgt_ded_live[q][e]) begin
          log_d.valid  = 1'b1;
          log_d.is_map = 1'b0;
          log_d.bank   = s3_ctx_q.bank;
          log_d.slot   = {s3_ctx_q.beat, 1'(q)};
          log_d.elem   = ElemFieldW'(e);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      log_q <= '0;
    end else begin
      evt_q <= evt_d;
      log_q <= log_d;
    end
  end

  assign evt_o     = evt_q;
  assign ded_log_o = log_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(OffsetInRange, enable && rdy_valid_i |-> cfg_i.offset <= OffsetW'(MaxOffset), clk_i,
              rst_ni)
  `GDB_ASSERT(OneStepPending, enable && rdy_valid_i |-> !pend_valid_q || start, clk_i, rst_ni)
  `GDB_ASSERT(NoStartMidStep, start |-> !run_valid_q || run_last, clk_i, rst_ni)
  // A ready pulse names the half just written, which must not be under read
  `GDB_ASSERT(ReadNotWrittenHalf, enable && rdy_valid_i && rd_valid_o |-> rd_o.half != rdy_i.half,
              clk_i, rst_ni)
  `GDB_ASSERT(PipesInStep, dot_valid[0] == dot_valid[1], clk_i, rst_ni)
  `GDB_ASSERT(BeatsInOrder, beat_valid_o && beat_o.tag.beat != '0 |-> $past(beat_valid_o)
                            && beat_o.tag.beat == $past(beat_o.tag.beat) + 1'b1, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(BeatValidKnown, beat_valid_o, clk_i, rst_ni)
  `GDB_ASSERT(OneOutcome, $onehot0({swap, cancel}), clk_i, rst_ni)
  `GDB_ASSERT(SwapAtDecision, swap || cancel |-> decide && sched_i.armed, clk_i, rst_ni)
  `GDB_ASSERT(MissedAtDecision, missed |-> decide && !head, clk_i, rst_ni)
  `GDB_ASSERT(SwapToStandby, swap |-> sched_i.bank != cfg_i.active_bank, clk_i, rst_ni)
  `GDB_ASSERT(HeadNeverDegraded, head |-> !degraded_q, clk_i, rst_ni)
  `GDB_ASSERT(BankSteadyInStep, beat_valid_o && beat_o.tag.beat != '0 |-> beat_o.tag.bank == $past
                                (beat_o.tag.bank), clk_i, rst_ni)
  `GDB_ASSERT(CalSteadyInStep, beat_valid_o && beat_o.tag.beat != '0 |-> beat_o.tag.cal == $past
                               (beat_o.tag.cal), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(OutcomeKnown, {swap, cancel, missed}, clk_i, rst_ni)

  // Flush on disable
  logic idle, quiet;

  assign idle = !pend_valid_q && !run_valid_q && run_beat_q == '0 && !pos_valid_q &&
      !degraded_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q &&
      dot_valid == '0;
  assign quiet = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q &&
      dot_valid == '0 && !beat_valid_o && evt_d == '0 && !log_d.valid;

  `GDB_ASSERT_FLUSH(flush, start, idle, quiet, clk_i, rst_ni)

endmodule
