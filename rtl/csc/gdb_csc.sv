// -----------------------------------------------------------------------------
// gdb_csc.sv : cascade adder, pairing and step integrity
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_csc
  import gdb_pkg::*;
  import gdb_csc_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only enable, role and position are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           local_valid_i,
    input  gdb_beat_t                      local_i,
    input  logic                           casc_in_tvalid_i,
    output logic                           casc_in_tready_o,
    input  logic          [CascTdataW-1:0] casc_in_tdata_i,
    input  logic          [CascTuserW-1:0] casc_in_tuser_i,
    input  logic                           casc_in_tlast_i,
    output logic                           casc_out_tvalid_o,
    input  logic                           casc_out_tready_i,
    output logic          [CascTdataW-1:0] casc_out_tdata_o,
    output logic          [CascTuserW-1:0] casc_out_tuser_o,
    output logic                           casc_out_tlast_o,
    output logic                           sw_valid_o,
    output gdb_beat_t                      sw_o,
    output logic                           mon_valid_o,
    output gdb_csc_evt_t                   evt_o,
    output gdb_announce_t                  announce_o
);

  localparam int unsigned CountW = $clog2(CscFifoDepth + 1);
  localparam int unsigned MaxMag = (1 << (CascW - 1)) - 1;

  // An upstream beat two steps ahead of the local head cannot pair within the
  // skew budget. It is dropped like a stale one, so a bad tag on an upstream
  // first beat never blocks the FIFO head.
  localparam int unsigned FarSteps = 2;
  localparam int unsigned StepKeyW = CascFrameW + StepW;

  // Twice the idle gap at the end of a beamformer step. An upstream silent
  // this long is not just between steps.
  localparam int unsigned QuietCycles = 2 * (StepCycles - NumBeats);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);

  logic enable, head, tail;

  assign enable = cfg_i.enable;
  assign head   = (cfg_i.position == '0);
  assign tail   = (cfg_i.role == RoleTail);

  // ---------------------------------------------------------------------------
  // Upstream side
  // ---------------------------------------------------------------------------
  logic up_valid;
  gdb_csc_up_t up;
  logic up_pop;
  gdb_csc_step_t up_discard;
  gdb_csc_step_t up_discard_second;
  logic up_empty;
  logic up_tag_err, up_beat_err, up_skew_ovf;

  gdb_csc_up u_up (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (enable && !head),
      .tvalid_i        (casc_in_tvalid_i),
      .tready_o        (casc_in_tready_o),
      .tdata_i         (casc_in_tdata_i),
      .tuser_i         (casc_in_tuser_i),
      .tlast_i         (casc_in_tlast_i),
      .head_valid_o    (up_valid),
      .head_o          (up),
      .head_pop_i      (up_pop),
      .discard_o       (up_discard),
      .discard_second_o(up_discard_second),
      .empty_o         (up_empty),
      .tag_err_o       (up_tag_err),
      .beat_err_o      (up_beat_err),
      .skew_ovf_o      (up_skew_ovf)
  );

  // ---------------------------------------------------------------------------
  // Local side: a step enters whole from its first beat or not at all
  // ---------------------------------------------------------------------------
  logic loc_ready;
  logic loc_push;
  logic loc_valid;
  gdb_beat_t loc;
  logic loc_pop;
  logic [CountW-1:0] loc_count;
  logic drop_d, drop_q;
  gdb_csc_step_t lost_d, lost_q;
  logic lost_clear;
  logic step_drop;

  always_comb begin
    drop_d    = drop_q;
    lost_d    = lost_q;
    loc_push  = 1'b0;
    step_drop = 1'b0;
    if (!enable) begin
      drop_d       = 1'b0;
      lost_d.valid = 1'b0;
    end else begin
      if (lost_clear) lost_d.valid = 1'b0;
      if (local_valid_i) begin
        if (local_i.tag.beat == '0) begin
          drop_d    = !loc_ready;
          loc_push  = loc_ready;
          step_drop = !loc_ready;
        end else if (!drop_q) begin
          loc_push = loc_ready;
          if (!loc_ready) begin
            // The step already entered: the rest is lost and padded at the output
            drop_d       = 1'b1;
            step_drop    = 1'b1;
            lost_d.valid = 1'b1;
            lost_d.frame = local_i.tag.frame;
            lost_d.step  = local_i.tag.step;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      lost_q <= '0;
    end else begin
      drop_q <= drop_d;
      lost_q <= lost_d;
    end
  end

  gdb_fifo #(
      .Depth(CscFifoDepth),
      .Width($bits(gdb_beat_t))
  ) u_loc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!enable),
      .in_valid_i (loc_push),
      .in_ready_o (loc_ready),
      .in_data_i  (local_i),
      .out_valid_o(loc_valid),
      .out_ready_i(loc_pop),
      .out_data_o (loc),
      .count_o    (loc_count)
  );

  // ---------------------------------------------------------------------------
  // Output stages
  // ---------------------------------------------------------------------------
  logic out_valid_q;
  logic out_start_q;
  gdb_ctag_t out_tag_q;
  gdb_map_t [NumPipes-1:0] out_map_q;
  gdb_cplx24_t [NumPipes-1:0] out_data_q;
  logic out_stale_d, out_stale_q;
  logic out_ready;
  logic out_adv;
  logic pair_valid_q;
  logic pair_start_q;
  gdb_ctag_t pair_tag_q;
  logic pair_use_up_q;
  gdb_map_t [NumPipes-1:0] pair_map_q;
  gdb_cplx24_t [NumPipes-1:0] pair_data_q;
  gdb_cplx24_t [NumPipes-1:0] pair_up_q;
  logic pair_adv;

  assign out_ready = (tail && !out_stale_q) || casc_out_tready_i;
  assign out_adv   = !out_valid_q || out_ready;
  assign pair_adv  = !pair_valid_q || out_adv;

  // ---------------------------------------------------------------------------
  // Pairing decision
  // ---------------------------------------------------------------------------
  logic seq_active_d, seq_active_q;
  logic [CascFrameW-1:0] seq_frame_d, seq_frame_q;
  logic [StepW-1:0] seq_step_d, seq_step_q;
  logic [BeatW-1:0] seq_beat_d, seq_beat_q;
  logic seq_bank_d, seq_bank_q;
  logic seq_cal_d, seq_cal_q;
  logic seq_start_d, seq_start_q;
  logic seq_degraded_d, seq_degraded_q;
  logic seq_bank_err_d, seq_bank_err_q;
  logic seq_cal_err_d, seq_cal_err_q;
  gdb_announce_t ann_d, ann_q;

  logic [KeyW-1:0] loc_key, up_key, key_diff;
  logic [StepKeyW-1:0] step_diff;
  logic loc_match, loc_first;
  logic up_same, up_old, up_new, up_far;
  logic head_expired, discard_here, lost_here;
  logic [CountW-1:0] wait_d, wait_q;
  logic wait_over;
  logic up_take;
  logic give_up;
  logic absent_d, absent_q;
  logic [QuietW-1:0] quiet_d, quiet_q;
  logic quiet;
  logic no_wait;
  logic fire, send_pair, send_alone, send_filler, discard_loc;
  logic count_alone, count_bank_err, count_cal_err, count_degraded;
  logic cal_mismatch;
  logic up_announce, loc_announce;
  gdb_beat_t beat;
  gdb_csc_pair_t pair_d;

  assign loc_key = {loc.tag.frame, loc.tag.step, loc.tag.beat};
  assign up_key = {up.tag.frame, up.tag.step, up.tag.beat};
  assign key_diff = up_key - loc_key;

  // Steps apart, without the beat numbers
  assign step_diff = {up.tag.frame, up.tag.step} - {loc.tag.frame, loc.tag.step};

  assign loc_first = loc.tag.beat == '0;
  assign loc_match = loc_valid && (seq_active_q ?
      (loc.tag.frame == seq_frame_q && loc.tag.step == seq_step_q && loc.tag.beat == seq_beat_q) :
      loc_first);
  assign up_same = up_valid && (key_diff == '0);
  assign up_old = up_valid && key_diff[KeyW-1];
  assign up_new = up_valid && !up_same && !up_old;
  assign up_far = up_new && (step_diff >= StepKeyW'(FarSteps));
  // A head beat leaves alone once the FIFO is nearly full or it has waited as
  // long as a full FIFO would take, so the last beats of a stream never stay
  assign head_expired = loc_count >= CountW'(CscFifoDepth - 1) || wait_over;
  // Judged on a FIFO with no beat on its way to the head either, so a beat
  // taken before the break still pairs
  assign discard_here = up_empty &&
                        ((up_discard.valid && up_discard.frame == loc.tag.frame &&
                          up_discard.step == loc.tag.step) ||
                         (up_discard_second.valid && up_discard_second.frame == loc.tag.frame &&
                          up_discard_second.step == loc.tag.step));
  assign lost_here = lost_q.valid && lost_q.frame == seq_frame_q && lost_q.step == seq_step_q;

  always_comb begin
    send_pair   = 1'b0;
    send_alone  = 1'b0;
    send_filler = 1'b0;
    discard_loc = 1'b0;
    up_pop      = 1'b0;
    count_alone = 1'b0;
    give_up     = 1'b0;
    if (enable && pair_adv) begin
      if (seq_active_q && !loc_match && (loc_valid || lost_here)) begin
        send_filler = 1'b1;
      end else if (!seq_active_q && loc_valid && !loc_first) begin
        discard_loc = 1'b1;
      end else if (loc_match) begin
        if (head) begin
          send_alone = 1'b1;
        end else if (up_same) begin
          send_pair = 1'b1;
          up_pop    = 1'b1;
        end else if (up_old || up_far) begin
          up_pop      = 1'b1;
          send_alone  = head_expired;
          count_alone = head_expired;
        end else if (up_new || discard_here) begin
          send_alone = 1'b1;
        end else if (head_expired || no_wait) begin
          send_alone  = 1'b1;
          count_alone = 1'b1;
          give_up     = 1'b1;
        end
      end
    end
  end

  assign fire    = send_pair || send_alone || send_filler;

  // Head wait, counted only while the output advances
  assign wait_over = wait_q >= CountW'(CscFifoDepth - 1);

  always_comb begin
    wait_d = wait_q;
    if (!enable || !loc_valid || loc_pop) begin
      wait_d = '0;
    end else if (pair_adv && !wait_over) begin
      wait_d = wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end
  assign loc_pop = send_pair || send_alone || discard_loc;

  // Once a beat leaves alone with the upstream FIFO empty, later beats skip the wait until an
  // upstream beat is taken. A step's first beat still waits unless the upstream is quiet, so a
  // lagging upstream still pairs.
  assign up_take = casc_in_tvalid_i && casc_in_tready_o;
  assign quiet   = quiet_q == QuietW'(QuietCycles);
  assign no_wait = absent_q && (!loc_first || quiet);

  always_comb begin
    quiet_d = quiet_q;
    if (!enable || up_take) begin
      quiet_d = '0;
    end else if (!quiet) begin
      quiet_d = quiet_q + 1'b1;
    end
  end

  always_comb begin
    absent_d = absent_q;
    if (!enable || up_take) begin
      absent_d = 1'b0;
    end else if (give_up) begin
      absent_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      absent_q <= 1'b0;
      quiet_q  <= '0;
    end else begin
      absent_q <= absent_d;
      quiet_q  <= quiet_d;
    end
  end

  // Announcement sources: a paired upstream beat of the last steps of a frame,
  // and on the head the beamformer's own beats
  assign up_announce  = send_pair && up.tag.swap && !head &&
                        up.tag.step >= StepW'(AnnounceFirstStep);
  assign loc_announce = (send_pair || send_alone) && loc.tag.swap && head &&
                        loc.tag.step >= StepW'(AnnounceFirstStep);

  // A paired beat keeps the local set bit and is degraded when the sets differ
  assign cal_mismatch = send_pair && up.tag.cal != loc.tag.cal;

  // Outgoing beat and its tag
  always_comb begin
    beat = loc;
    if (send_filler) begin
      beat           = '0;
      beat.start     = seq_start_q;
      beat.tag.frame = seq_frame_q;
      beat.tag.step  = seq_step_q;
      beat.tag.beat  = seq_beat_q;
      beat.tag.bank  = seq_bank_q;
      beat.tag.cal   = seq_cal_q;
    end
    beat.tag.degraded = beat.tag.degraded || send_filler || (send_alone && !head) ||
                        (send_pair && up.tag.degraded) || cal_mismatch;
    if (loc.tag.swap && !send_filler) begin
      beat.tag.swap      = 1'b1;
      beat.tag.swap_bank = loc.tag.swap_bank;
    end else if (up_announce) begin
      beat.tag.swap      = 1'b1;
      beat.tag.swap_bank = up.tag.swap_bank;
    end else if (ann_q.valid && ann_q.frame == beat.tag.frame) begin
      beat.tag.swap      = 1'b1;
      beat.tag.swap_bank = ann_q.bank;
    end else begin
      beat.tag.swap      = 1'b0;
      beat.tag.swap_bank = 1'b0;
    end
  end

  assign pair_d.beat   = beat;
  assign pair_d.up     = up.data;
  assign pair_d.use_up = send_pair;

  // Step sequence, announcement and per-step flags
  always_comb begin
    seq_active_d   = seq_active_q;
    seq_frame_d    = seq_frame_q;
    seq_step_d     = seq_step_q;
    seq_beat_d     = seq_beat_q;
    seq_bank_d     = seq_bank_q;
    seq_cal_d      = seq_cal_q;
    seq_start_d    = seq_start_q;
    seq_degraded_d = seq_degraded_q;
    seq_bank_err_d = seq_bank_err_q;
    seq_cal_err_d  = seq_cal_err_q;
    ann_d          = ann_q;
    lost_clear     = 1'b0;
    count_bank_err = 1'b0;
    count_cal_err  = 1'b0;
    count_degraded = 1'b0;
    if (!enable) begin
      seq_active_d = 1'b0;
      ann_d.valid  = 1'b0;
    end else if (fire) begin
      if (!seq_active_q) begin
        seq_active_d   = 1'b1;
        seq_frame_d    = loc.tag.frame;
        seq_step_d     = loc.tag.step;
        seq_bank_d     = loc.tag.bank;
        seq_cal_d      = loc.tag.cal;
        seq_start_d    = loc.start;
        seq_degraded_d = 1'b0;
        seq_bank_err_d = 1'b0;
        seq_cal_err_d  = 1'b0;
        if (ann_q.frame != loc.tag.frame) ann_d.valid = 1'b0;
      end
      seq_beat_d = beat.tag.beat + 1'b1;
      if (send_pair && up.tag.bank != loc.tag.bank) begin
        count_bank_err = !seq_bank_err_d;
        seq_bank_err_d = 1'b1;
      end
      if (cal_mismatch) begin
        count_cal_err = !seq_cal_err_d;
        seq_cal_err_d = 1'b1;
      end
      if (up_announce) begin
        ann_d.valid = 1'b1;
        ann_d.bank  = up.tag.swap_bank;
        ann_d.frame = up.tag.frame;
      end else if (loc_announce) begin
        ann_d.valid = 1'b1;
        ann_d.bank  = loc.tag.swap_bank;
        ann_d.frame = loc.tag.frame;
      end
      if (beat.tag.degraded) seq_degraded_d = 1'b1;
      if (beat.tag.beat == BeatW'(NumBeats - 1)) begin
        seq_active_d   = 1'b0;
        seq_beat_d     = '0;
        lost_clear     = lost_here;
        count_degraded = tail && seq_degraded_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q   <= 1'b0;
      seq_frame_q    <= '0;
      seq_step_q     <= '0;
      seq_beat_q     <= '0;
      seq_bank_q     <= 1'b0;
      seq_cal_q      <= 1'b0;
      seq_start_q    <= 1'b0;
      seq_degraded_q <= 1'b0;
      seq_bank_err_q <= 1'b0;
      seq_cal_err_q  <= 1'b0;
      ann_q          <= '0;
    end else begin
      seq_active_q   <= seq_active_d;
      seq_frame_q    <= seq_frame_d;
      seq_step_q     <= seq_step_d;
      seq_beat_q     <= seq_beat_d;
      seq_bank_q     <= seq_bank_d;
      seq_cal_q      <= seq_cal_d;
      seq_start_q    <= seq_start_d;
      seq_degraded_q <= seq_degraded_d;
      seq_bank_err_q <= seq_bank_err_d;
      seq_cal_err_q  <= seq_cal_err_d;
      ann_q          <= ann_d;
    end
  end

  assign announce_o = ann_q;

  // ---------------------------------------------------------------------------
  // Pair register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else if (!enable) begin
      pair_valid_q <= 1'b0;
    end else if (pair_adv) begin
      pair_valid_q <= fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_start_q  <= 1'b0;
      pair_tag_q    <= '0;
      pair_use_up_q <= 1'b0;
    end else if (pair_adv && fire) begin
      pair_start_q  <= pair_d.beat.start;
      pair_tag_q    <= pair_d.beat.tag;
      pair_use_up_q <= pair_d.use_up;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_adv && fire) begin
      pair_map_q  <= pair_d.beat.map;
      pair_data_q <= pair_d.beat.data;
      pair_up_q   <= pair_d.up;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum, sat(local + upstream, 24)
  // ---------------------------------------------------------------------------
  function automatic logic signed [CascW-1:0] sat_sum(
      input logic signed [CascW-1:0] a, input logic signed [CascW-1:0] b, output logic clipped);
    logic signed [CascW:0] sum;
    sum = (CascW + 1)'(a) + (CascW + 1)'(b);
    clipped = 1'b1;
    if (sum > $signed((CascW + 1)'(MaxMag))) return CascW'(MaxMag);
    if (sum < -$signed((CascW + 1)'(MaxMag))) return -CascW'(MaxMag);
    clipped = 1'b0;
    return CascW'(sum);
  endfunction

  gdb_beat_t sum_beat;
  logic [NumPipes-1:0][1:0] clip;
  gdb_cplx24_t [NumPipes-1:0] up_term;

  always_comb begin
    sum_beat.start = pair_start_q;
    sum_beat.tag   = pair_tag_q;
    sum_beat.map   = pair_map_q;
    for (int unsigned q = 0; q < NumPipes; q++) begin
      up_term[q] = pair_use_up_q ? pair_up_q[q] : '0;
      sum_beat.data[q].i = sat_sum(pair_data_q[q].i, up_term[q].i, clip[q][0]);
      sum_beat.data[q].q = sat_sum(pair_data_q[q].q, up_term[q].q, clip[q][1]);
    end
  end

  // A beat on the cascade port stays there across a disable until it is
  // taken, because AXI4-Stream never withdraws TVALID. It is marked stale, so
  // it keeps to the cascade port and is not shown to the monitor.
  assign out_stale_d = out_valid_q && !out_ready && (out_stale_q || !enable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!enable) begin
      out_valid_q <= out_valid_q && !out_ready;
    end else if (out_adv) begin
      out_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_start_q <= 1'b0;
      out_tag_q   <= '0;
    end else if (out_adv && pair_valid_q) begin
      out_start_q <= sum_beat.start;
      out_tag_q   <= sum_beat.tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stale_q <= 1'b0;
    end else begin
      out_stale_q <= out_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_adv && pair_valid_q) begin
      out_map_q  <= sum_beat.map;
      out_data_q <= sum_beat.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  assign casc_out_tvalid_o = out_valid_q && (!tail || out_stale_q);
  assign casc_out_tdata_o  = CascTdataW'(out_data_q);
  assign casc_out_tuser_o  = out_tag_q;
  assign casc_out_tlast_o  = out_tag_q.beat == BeatW'(NumBeats - 1);
  assign sw_valid_o        = out_valid_q && tail && !out_stale_q;
  assign sw_o.start        = out_start_q;
  assign sw_o.tag          = out_tag_q;
  assign sw_o.map          = out_map_q;
  assign sw_o.data         = out_data_q;
  assign mon_valid_o       = out_valid_q && out_ready && !out_stale_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  gdb_csc_evt_t evt_d, evt_q;
  logic sum_fire;

  assign sum_fire = enable && out_adv && pair_valid_q;

  always_comb begin
    evt_d               = '0;
    evt_d.sat           = sum_fire ? 3'(unsigned'($countones(clip))) : '0;
    evt_d.tag_err       = up_tag_err;
    evt_d.bank_err      = count_bank_err;
    evt_d.cal_err       = count_cal_err;
    evt_d.beat_err      = up_beat_err;
    evt_d.skew_ovf      = up_skew_ovf;
    evt_d.local_alone   = count_alone;
    evt_d.step_drop     = step_drop;
    evt_d.degraded_step = count_degraded;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic out_fire;
  logic [BeatW-1:0] order_beat_q;

  assign out_fire = out_valid_q && out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_beat_q <= '0;
    end else if (!enable) begin
      order_beat_q <= '0;
    end else if (out_fire && !out_stale_q) begin
      order_beat_q <= (out_tag_q.beat == BeatW'(NumBeats - 1)) ? '0 : out_tag_q.beat + 1'b1;
    end
  end

  `GDB_ASSERT(SlotOrder, out_fire && !out_stale_q |-> out_tag_q.beat == order_beat_q, clk_i, rst_ni)
  `GDB_ASSERT(LocalNoOverflowPush, loc_push |-> loc_ready, clk_i, rst_ni)
  `GDB_ASSERT(LocalPopValid, loc_pop |-> loc_valid, clk_i, rst_ni)
  `GDB_ASSERT(UpPopOnDecision, up_pop |-> enable && pair_adv && loc_match, clk_i, rst_ni)
  `GDB_ASSERT(WaitBound, wait_q <= CountW'(CscFifoDepth - 1), clk_i, rst_ni)
  `GDB_ASSERT(CascOutStable,
              casc_out_tvalid_o && !casc_out_tready_i |=> casc_out_tvalid_o && $stable
              (casc_out_tdata_o) && $stable(casc_out_tuser_o) && $stable(casc_out_tlast_o), clk_i,
              rst_ni)
  `GDB_ASSERT(CascOutStopsOnDisable,
              !enable && (!casc_out_tvalid_o || casc_out_tready_i) |=> !casc_out_tvalid_o, clk_i,
              rst_ni)
  `GDB_ASSERT(StaleOnlyOnCascPort, out_stale_q |-> out_valid_q && !sw_valid_o && !mon_valid_o,
              clk_i, rst_ni)
  `GDB_ASSERT(HeadNotReady, head |-> !casc_in_tready_o, clk_i, rst_ni)
  `GDB_ASSERT(TailNoCascOut, tail && !out_stale_q |-> !casc_out_tvalid_o, clk_i, rst_ni)
  `GDB_ASSERT(OneOutcome, $onehot0({send_pair, send_alone, send_filler, discard_loc}), clk_i,
              rst_ni)
  `GDB_ASSERT_KNOWN(OutValidKnown, out_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(AnnounceOnLastSteps, ann_q.valid |-> !seq_active_q || seq_frame_q == ann_q.frame,
              clk_i, rst_ni)
  `GDB_ASSERT(AnnounceOneSource, !(up_announce && loc_announce), clk_i, rst_ni)
  `GDB_ASSERT(CalMismatchDegraded,
              cal_mismatch |-> beat.tag.degraded && beat.tag.cal == loc.tag.cal, clk_i, rst_ni)
  `GDB_ASSERT(CalErrOncePerStep,
              count_cal_err |-> cal_mismatch && !(seq_active_q && seq_cal_err_q), clk_i, rst_ni)
  // verilog_format: off
  `GDB_ASSERT(AbsentNoWait,
              enable && pair_adv && no_wait && loc_match && !head && !up_valid && !discard_here
                  |-> send_alone,
              clk_i, rst_ni)
  // verilog_format: on
  `GDB_ASSERT(AbsentEndsOnTake, up_take |=> !absent_q, clk_i, rst_ni)

endmodule
