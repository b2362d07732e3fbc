// -----------------------------------------------------------------------------
// tb_gdb_csc.sv : cascade unit testbench with a rule-level reference
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_csc;
  import gdb_pkg::*;
  import gdb_csc_pkg::*;

  localparam int unsigned MaxMag = (1 << (CascW - 1)) - 1;
  localparam int unsigned Base = 200;
  // Local port to output on a beat that does not wait
  localparam int unsigned LateLimit = 16;

  // Upstream faults
  typedef enum int {
    FaultNone,
    FaultWrongFrame,
    FaultMissing,
    FaultExtra,
    FaultAbsent,
    FaultCut,
    FaultOlder,
    FaultLastFirst,
    FaultNextStep,
    FaultTwoFrame,
    FaultTwoStep
  } fault_e;

  // How an output beat may be formed
  typedef enum int {
    ModePair,
    ModeAlone,
    ModeEither,
    ModeAny
  } mode_e;

  typedef struct {
    logic [CascFrameW-1:0] frame;
    logic [StepW-1:0]      step;
    logic                  bank;
    logic                  up_bank;
    int                    skew;
    fault_e                fault;
    int unsigned           fault_beat;
    logic                  up_swap;
    logic                  up_swap_bank;
    logic                  up_degraded;
    logic                  loc_swap;
    logic                  loc_cal;
    logic                  up_cal;
    int unsigned           either_beats;
    int unsigned           late_limit;
  } step_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  gdb_cfg_t cfg;
  logic local_valid;
  gdb_beat_t local_beat;
  logic in_tvalid;
  logic in_tready;
  logic [CascTdataW-1:0] in_tdata;
  logic [CascTuserW-1:0] in_tuser;
  logic in_tlast;
  logic out_tvalid;
  logic out_tready;
  logic [CascTdataW-1:0] out_tdata;
  logic [CascTuserW-1:0] out_tuser;
  logic out_tlast;
  logic sw_valid;
  gdb_beat_t sw_beat;
  logic mon_valid;
  gdb_csc_evt_t evt;
  gdb_announce_t announce;

  always #1.5625 clk = !clk;

  gdb_csc u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .local_valid_i    (local_valid),
      .local_i          (local_beat),
      .casc_in_tvalid_i (in_tvalid),
      .casc_in_tready_o (in_tready),
      .casc_in_tdata_i  (in_tdata),
      .casc_in_tuser_i  (in_tuser),
      .casc_in_tlast_i  (in_tlast),
      .casc_out_tvalid_o(out_tvalid),
      .casc_out_tready_i(out_tready),
      .casc_out_tdata_o (out_tdata),
      .casc_out_tuser_o (out_tuser),
      .casc_out_tlast_o (out_tlast),
      .sw_valid_o       (sw_valid),
      .sw_o             (sw_beat),
      .mon_valid_o      (mon_valid),
      .evt_o            (evt),
      .announce_o       (announce)
  );

  // ---------------------------------------------------------------------------
  // Stimulus tables, indexed by cycle
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  gdb_beat_t loc_at[int unsigned];
  gdb_csc_up_t up_at[int unsigned];
  logic up_last_at[int unsigned];
  int unsigned stall_from = 0;
  int unsigned stall_to = 0;
  bit bursts = 0;
  bit hold_low = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // About three times a passing run of 237,562 cycles
  localparam int unsigned WatchdogCycles = 680_000;
  `include "gdb_tb_watchdog.svh"

  always @(negedge clk) begin
    local_valid = loc_at.exists(cycle);
    local_beat = local_valid ? loc_at[cycle] : 'x;
    in_tvalid = up_at.exists(cycle);
    in_tdata = in_tvalid ? up_at[cycle].data : 'x;
    in_tuser = in_tvalid ? up_at[cycle].tag : 'x;
    in_tlast = in_tvalid ? up_last_at[cycle] : 1'bx;
    out_tready  = !(cycle >= stall_from && cycle < stall_to) &&
                  !(bursts && (cycle % StepCycles) < 40) && !hold_low;
  end

  // ---------------------------------------------------------------------------
  // Reference: local and upstream beats by key, expected form of each beat
  // ---------------------------------------------------------------------------
  typedef logic [KeyW-1:0] key_t;

  gdb_beat_t ref_loc[key_t];
  gdb_csc_up_t ref_up[key_t];
  mode_e ref_mode[key_t];
  int unsigned ref_in[key_t];
  int unsigned ref_limit[key_t];
  int unsigned seen[key_t];
  key_t step_keys[$];

  int unsigned errors = 0;
  int unsigned beats_out = 0;
  int unsigned filler_swaps = 0;
  int unsigned alone_swaps = 0;
  int unsigned filler_beats = 0;
  bit cal_split = 1'b0;

  // Expected and observed event totals
  int unsigned
      exp_sat, exp_tag_err, exp_beat_err, exp_bank_err, exp_degraded_step, exp_alone, exp_alone_min;
  int unsigned exp_cal_err, exp_cal_err_min;
  int unsigned got_sat, got_tag_err, got_beat_err, got_bank_err, got_skew_ovf, got_cal_err;
  int unsigned got_alone, got_step_drop, got_degraded_step;

  function automatic key_t make_key(input logic [CascFrameW-1:0] frame,
                                    input logic [StepW-1:0] step, input int unsigned beat);
    return {frame, step, BeatW'(beat)};
  endfunction

  function automatic gdb_cplx24_t random_value();
    gdb_cplx24_t   value;
    int signed draw;
    draw = $signed($urandom_range(2 * MaxMag, 0)) - $signed(MaxMag);
    value.i = CascW'(draw);
    draw = $signed($urandom_range(2 * MaxMag, 0)) - $signed(MaxMag);
    value.q = CascW'(draw);
    return value;
  endfunction

  function automatic logic signed [CascW-1:0] sat_add(
      input logic signed [CascW-1:0] a, input logic signed [CascW-1:0] b, inout int unsigned count);
    longint sum;
    sum = longint'(a) + longint'(b);
    if (sum > longint'(MaxMag)) begin
      count++;
      return CascW'(MaxMag);
    end
    if (sum < -longint'(MaxMag)) begin
      count++;
      return -CascW'(MaxMag);
    end
    return CascW'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Step builder: local beats, the upstream stream and the expected forms
  // ---------------------------------------------------------------------------
  // Upstream check rules written from the cascade rules: a beat is good while
  // its step is intact, and the first fault of a step discards the rest.
  task automatic build_step(input step_t s, input int unsigned start, input bit head_role,
                            input bit exact);
    int unsigned up_cycle;
    int signed up_start;
    bit broken;
    bit any_pair, any_either;
    up_start   = int'(start) + s.skew;
    up_cycle   = up_start;
    broken     = 1'b0;
    any_pair   = 1'b0;
    any_either = 1'b0;
    if (s.loc_cal != s.up_cal) cal_split = 1'b1;
    step_keys.push_back(make_key(s.frame, s.step, 0));
    for (int unsigned j = 0; j < NumBeats; j++) begin
      gdb_beat_t lb;
      gdb_csc_up_t ub;
      key_t key;
      key = make_key(s.frame, s.step, j);
      lb.start = (s.step == 0);
      lb.tag = '0;
      lb.tag.frame = s.frame;
      lb.tag.step = s.step;
      lb.tag.beat = BeatW'(j);
      lb.tag.bank = s.bank;
      lb.tag.swap = s.loc_swap;
      lb.tag.swap_bank = s.loc_swap;
      lb.tag.cal = s.loc_cal;
      for (int q = 0; q < NumPipes; q++) begin
        lb.map[q] = gdb_map_t'($urandom);
        lb.map[q].bin = BinW'($urandom);
        lb.data[q] = random_value();
      end
      loc_at[start+j] = lb;
      ref_loc[key] = lb;
      ref_in[key] = start + j;
      ref_limit[key] = s.late_limit;

      ub.tag = lb.tag;
      ub.tag.bank = s.up_bank;
      ub.tag.swap = s.up_swap;
      ub.tag.swap_bank = s.up_swap_bank;
      ub.tag.degraded = s.up_degraded && (j % 7 == 3);
      ub.tag.cal = s.up_cal;
      for (int q = 0; q < NumPipes; q++) ub.data[q] = random_value();

      // Upstream stream with its fault
      if (s.fault == FaultAbsent || (s.fault == FaultCut && j >= s.fault_beat)) begin
        broken = 1'b1;
      end else if (s.fault == FaultMissing && j == s.fault_beat) begin
        broken = 1'b1;
      end else begin
        gdb_csc_up_t sent;
        sent = ub;
        if (s.fault == FaultOlder) sent.tag.frame = s.frame - 16'd1;
        if (s.fault == FaultWrongFrame && j == s.fault_beat) begin
          sent.tag.frame = s.frame + 16'd3;
          broken = 1'b1;
        end
        if (s.fault == FaultNextStep && j == s.fault_beat) begin
          sent.tag.step = s.step + 1'b1;
          broken = 1'b1;
        end
        if (s.fault == FaultTwoFrame && (j == 1 || j == 2)) begin
          sent.tag.frame = s.frame + 16'd3;
          broken = 1'b1;
        end
        if (s.fault == FaultTwoStep && (j == 1 || j == 2)) begin
          sent.tag.step = s.step + 1'b1;
          broken = 1'b1;
        end
        if (s.fault == FaultOlder || s.fault == FaultLastFirst) broken = 1'b1;
        up_at[up_cycle] = sent;
        up_last_at[up_cycle] = (j == NumBeats - 1) || (s.fault == FaultLastFirst && j == 0);
        up_cycle++;
        if (s.fault == FaultExtra && j == s.fault_beat) begin
          up_at[up_cycle] = sent;
          up_last_at[up_cycle] = 1'b0;
          up_cycle++;
        end
      end
      if (!broken) ref_up[key] = ub;

      if (head_role) ref_mode[key] = ModeAlone;
      else if (!exact) ref_mode[key] = ModeAny;
      else if (broken) ref_mode[key] = ModeAlone;
      else ref_mode[key] = ModePair;
      if (s.fault == FaultExtra && j > s.fault_beat) ref_mode[key] = ModeAlone;
      if (s.fault == FaultExtra && j > s.fault_beat) ref_up.delete(key);
      if (j < s.either_beats && ref_mode[key] == ModePair) ref_mode[key] = ModeEither;
      if (ref_mode[key] == ModePair) any_pair = 1'b1;
      if (ref_mode[key] == ModeEither) any_either = 1'b1;
    end
    if (exact && !head_role) begin
      if (s.fault == FaultWrongFrame || s.fault == FaultNextStep || s.fault == FaultTwoFrame ||
          s.fault == FaultTwoStep)
        exp_tag_err++;
      if (s.fault == FaultMissing || s.fault == FaultExtra || s.fault == FaultLastFirst)
        exp_beat_err++;
      if (s.bank != s.up_bank) exp_bank_err++;
      // Set mismatch: once for an output step with at least one pair
      if (s.loc_cal != s.up_cal) begin
        if (any_pair) exp_cal_err_min++;
        if (any_pair || any_either) exp_cal_err++;
      end
      // A cut step counts its beat error at the next upstream beat 0. Its local
      // beats past the cut leave alone, counted unless the next upstream step
      // has arrived first, which leaves at most a FIFO of them uncounted.
      if (s.fault == FaultCut) begin
        exp_beat_err++;
        exp_alone += NumBeats - s.fault_beat;
        exp_alone_min += NumBeats - s.fault_beat - CscFifoDepth;
      end
      // A silent step follows a cut or a wait with an empty upstream FIFO, so
      // none of its beats wait, and every one counts
      if (s.fault == FaultAbsent) begin
        exp_alone += NumBeats;
        exp_alone_min += NumBeats;
      end
      // Every beat of an older step waits out the limit, except those still
      // queued when the next upstream step arrives
      if (s.fault == FaultOlder) begin
        exp_alone += NumBeats;
        exp_alone_min += NumBeats - CscFifoDepth;
      end
      exp_alone += s.either_beats;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output checker
  // ---------------------------------------------------------------------------
  bit tail_role;
  bit head_role_now;
  bit filler_ok;
  logic [BeatW-1:0] order_beat = '0;
  bit step_degraded;

  // Announcement reference
  bit ann_valid = 1'b0;
  logic ann_bank;
  logic [CascFrameW-1:0] ann_frame;

  // A beat kept on the cascade port across a disable
  bit stale = 1'b0;
  bit held_prev = 1'b0;
  logic [CascTdataW+CascTuserW:0] held_word;
  int unsigned stale_beats = 0;

  always @(posedge clk) begin
    bit fired;
    gdb_beat_t ob;
    // Flops hold random values until the first clock edge in reset
    fired = rst_n && (tail_role ? sw_valid : (out_tvalid && out_tready));

    // AXI4-Stream: a shown beat stays, unchanged, until it is taken
    if (!rst_n) begin
      stale = 1'b0;
      held_prev = 1'b0;
    end else begin
      if (held_prev && (!out_tvalid || {out_tlast, out_tuser, out_tdata} !== held_word)) begin
        errors++;
        $display("CASCADE BEAT WITHDRAWN OR CHANGED before the transfer");
      end
      held_prev = out_tvalid && !out_tready;
      held_word = {out_tlast, out_tuser, out_tdata};

      // The monitor sees every beat that leaves, except one held across a disable
      if (mon_valid !== (fired && !stale)) begin
        errors++;
        $display("MONITOR VALID %0d, expected %0d (stale %0d)", mon_valid, fired && !stale, stale);
      end
    end

    if (tail_role) begin
      ob = sw_beat;
      if (out_tvalid) begin
        errors++;
        $display("TAIL DROVE CASCADE OUTPUT");
      end
    end else begin
      ob.start = 1'bx;
      ob.tag   = gdb_ctag_t'(out_tuser);
      ob.data  = out_tdata;
      ob.map   = 'x;
      if (out_tvalid && out_tlast !== (ob.tag.beat == NumBeats - 1)) begin
        errors++;
        $display("TLAST WRONG on beat %0d", ob.tag.beat);
      end
    end
    if (fired) check_beat(ob);

    // After a disable the next beat starts a step, once a held beat has gone
    if (fired && stale) begin
      stale_beats++;
      order_beat = '0;
    end
    if (rst_n && !cfg.enable && !out_tvalid) order_beat = '0;
    stale = rst_n && out_tvalid && !out_tready && (stale || !cfg.enable);
  end

  task automatic check_beat(input gdb_beat_t ob);
    key_t key;
    gdb_beat_t lb;
    gdb_csc_up_t ub;
    logic signed [CascW-1:0] si, sq;
    bit pair_ok, alone_ok, filler_match;
    bit exp_swap;
    logic exp_swap_bank;
    int unsigned dummy;
    beats_out++;
    key = make_key(ob.tag.frame, ob.tag.step, ob.tag.beat);

    // Order and whole steps
    if (ob.tag.beat !== order_beat) begin
      errors++;
      $display("ORDER: beat %0d, expected %0d", ob.tag.beat, order_beat);
    end
    order_beat = (ob.tag.beat == NumBeats - 1) ? '0 : ob.tag.beat + 1'b1;

    if (!ref_loc.exists(key)) begin
      errors++;
      $display("UNKNOWN BEAT %h", key);
      return;
    end
    seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
    lb = ref_loc[key];

    // Cycles from the local port to the output
    if (ref_limit[key] != 0 && cycle - ref_in[key] > ref_limit[key]) begin
      errors++;
      if (errors < 20)
        $display(
            "LATE at %h: %0d cycles, at most %0d expected", key, cycle - ref_in[key], ref_limit[key]
        );
    end

    // Announcement: latched from a paired upstream beat, held to the end of its frame
    if (ob.tag.beat == 0 && ann_valid && ann_frame != ob.tag.frame) ann_valid = 1'b0;
    pair_ok = 1'b0;
    if (ref_up.exists(key)) begin
      ub = ref_up[key];
      dummy = 0;
      pair_ok = 1'b1;
      for (int q = 0; q < NumPipes; q++) begin
        si = sat_add(lb.data[q].i, ub.data[q].i, dummy);
        sq = sat_add(lb.data[q].q, ub.data[q].q, dummy);
        if (ob.data[q].i !== si || ob.data[q].q !== sq) pair_ok = 1'b0;
      end
      // A pair of two calibration sets is degraded
      if (ob.tag.degraded !== (lb.tag.degraded | ub.tag.degraded | (lb.tag.cal ^ ub.tag.cal)))
        pair_ok = 1'b0;
    end
    alone_ok = (ob.data == lb.data) && (ob.tag.degraded === !head_role_now);
    filler_match = (ob.data == '0) && ob.tag.degraded && (!tail_role || ob.map == '0);

    case (ref_mode[key])
      ModePair:
      if (!pair_ok) begin
        errors++;
        if (errors < 20)
          $display("PAIR MISMATCH at %h: got %h deg %0d", key, ob.data, ob.tag.degraded);
      end
      ModeAlone:
      if (!alone_ok) begin
        errors++;
        if (errors < 20)
          $display("ALONE MISMATCH at %h: got %h deg %0d", key, ob.data, ob.tag.degraded);
      end
      ModeEither:
      if (!pair_ok && !alone_ok) begin
        errors++;
        if (errors < 20) $display("EITHER MISMATCH at %h", key);
      end
      default:
      if (!pair_ok && !alone_ok && !(filler_ok && filler_match)) begin
        errors++;
        if (errors < 20)
          $display("ANY MISMATCH at %h: got %h deg %0d", key, ob.data, ob.tag.degraded);
      end
    endcase

    // Saturations of the expected sum
    if (ref_mode[key] == ModePair || (ref_mode[key] == ModeEither && pair_ok && !alone_ok)) begin
      for (int q = 0; q < NumPipes; q++) begin
        void'(sat_add(lb.data[q].i, ub.data[q].i, exp_sat));
        void'(sat_add(lb.data[q].q, ub.data[q].q, exp_sat));
      end
    end

    // Only the last steps of a frame announce: a paired upstream beat on other
    // tiles, the beamformer's own beat on the head
    if (!head_role_now && pair_ok && ub.tag.swap && ref_mode[key] != ModeAlone &&
        ob.tag.step >= StepsPerFrame - AnnounceSteps) begin
      ann_valid = 1'b1;
      ann_bank  = ub.tag.swap_bank;
      ann_frame = ub.tag.frame;
    end
    if (head_role_now && lb.tag.swap && alone_ok && ob.tag.step >= StepsPerFrame - AnnounceSteps)
    begin
      ann_valid = 1'b1;
      ann_bank  = lb.tag.swap_bank;
      ann_frame = lb.tag.frame;
    end
    exp_swap = lb.tag.swap || (ann_valid && ann_frame == ob.tag.frame);
    exp_swap_bank = lb.tag.swap ? lb.tag.swap_bank : ann_bank;
    if (filler_match && !pair_ok && !alone_ok) filler_beats++;
    if (filler_match && !pair_ok && !alone_ok && ob.tag.swap) filler_swaps++;
    if (!pair_ok && !(ref_mode[key] == ModeAny && filler_match) && ob.tag.swap) alone_swaps++;
    if (ob.tag.swap !== exp_swap || (exp_swap && ob.tag.swap_bank !== exp_swap_bank)) begin
      errors++;
      if (errors < 20)
        $display(
            "SWAP at %h: got %0d/%0d exp %0d/%0d",
            key,
            ob.tag.swap,
            ob.tag.swap_bank,
            exp_swap,
            exp_swap_bank
        );
    end

    // Tag fields and local map
    if (ob.tag.bank !== lb.tag.bank) begin
      errors++;
      $display("BANK at %h", key);
    end
    // Paired, local-only and filler beats all carry the local set bit
    if (ob.tag.cal !== lb.tag.cal) begin
      errors++;
      if (errors < 20) $display("CAL at %h: got %0d, expected %0d", key, ob.tag.cal, lb.tag.cal);
    end
    if (tail_role && !(filler_ok && filler_match) && (ob.map !== lb.map || ob.start !== lb.start)) begin
      errors++;
      $display("MAP at %h", key);
    end

    // Degraded steps at the tail
    if (ob.tag.beat == 0) step_degraded = 1'b0;
    if (ob.tag.degraded) step_degraded = 1'b1;
    if (ob.tag.beat == NumBeats - 1 && step_degraded && tail_role) exp_degraded_step++;
  endtask

  // Event totals
  always @(posedge clk) begin
    if (rst_n) begin
      got_sat += evt.sat;
      got_tag_err += evt.tag_err;
      got_beat_err += evt.beat_err;
      got_bank_err += evt.bank_err;
      got_cal_err += evt.cal_err;
      got_skew_ovf += evt.skew_ovf;
      got_alone += evt.local_alone;
      got_step_drop += evt.step_drop;
      got_degraded_step += evt.degraded_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Upstream TREADY
  // ---------------------------------------------------------------------------
  // High exactly while enabled and out of reset on every position but 0, so an
  // upstream beat shown in the first disabled cycle is not taken. Flops hold
  // random values until the first clock edge in reset.
  bit ready_armed = 1'b0;
  int unsigned ready_errors = 0;
  int unsigned ready_high_cycles = 0;
  int unsigned ready_refused_beats = 0;

  always @(posedge clk) begin
    logic expected;
    expected = rst_n && cfg.enable && (cfg.position != '0);
    if (ready_armed && in_tready !== expected) begin
      ready_errors++;
      if (ready_errors < 10) begin
        $display("UPSTREAM TREADY %b at cycle %0d, expected %b (enable %b, position %0d)",
                 in_tready, cycle, expected, cfg.enable, cfg.position);
      end
    end
    if (ready_armed && expected) ready_high_cycles++;
    if (ready_armed && rst_n && in_tvalid && !cfg.enable) ready_refused_beats++;
    if (!rst_n) ready_armed = 1'b1;
  end

  // Announcement port against the reference, away from step edges
  always @(negedge clk) begin
    if (cfg.enable && order_beat > 10 && order_beat < 1100) begin
      if (announce.valid !== ann_valid ||
          (ann_valid && (announce.bank !== ann_bank || announce.frame !== ann_frame))) begin
        errors++;
        if (errors < 20)
          $display("ANNOUNCE PORT %0d/%0d/%0d", announce.valid, announce.bank, announce.frame);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic step_t plain_step(input int unsigned frame, input int unsigned step);
    step_t s;
    s.frame = CascFrameW'(frame);
    s.step = StepW'(step);
    s.bank = 1'b0;
    s.up_bank = 1'b0;
    s.skew = 0;
    s.fault = FaultNone;
    s.fault_beat = 0;
    s.up_swap = 1'b0;
    s.up_swap_bank = 1'b0;
    s.up_degraded = 1'b0;
    s.loc_swap = 1'b0;
    s.loc_cal = 1'b0;
    s.up_cal = 1'b0;
    s.either_beats = 0;
    s.late_limit = 0;
    return s;
  endfunction

  task automatic clear_tables();
    loc_at.delete();
    up_at.delete();
    up_last_at.delete();
    ref_loc.delete();
    ref_up.delete();
    ref_mode.delete();
    ref_in.delete();
    ref_limit.delete();
    seen.delete();
    step_keys.delete();
    exp_sat = 0;
    exp_tag_err = 0;
    exp_beat_err = 0;
    exp_bank_err = 0;
    exp_cal_err = 0;
    exp_cal_err_min = 0;
    exp_degraded_step = 0;
    exp_alone = 0;
    exp_alone_min = 0;
    got_sat = 0;
    got_tag_err = 0;
    got_beat_err = 0;
    got_bank_err = 0;
    got_cal_err = 0;
    got_skew_ovf = 0;
    got_alone = 0;
    got_step_drop = 0;
    got_degraded_step = 0;
    ann_valid = 1'b0;
    filler_swaps = 0;
    alone_swaps = 0;
    filler_beats = 0;
    cal_split = 1'b0;
    order_beat = '0;
    stall_from = 0;
    stall_to = 0;
    bursts = 0;
    hold_low = 0;
    stale_beats = 0;
  endtask

  task automatic run_phase(input string name, input step_t steps[$], input gdb_role_e role,
                           input logic [2:0] position, input bit exact);
    int unsigned start;
    $display("phase: %s", name);
    // Disable flushes the unit between phases
    @(negedge clk);
    cfg.enable = 1'b0;
    repeat (4) @(negedge clk);
    clear_tables();
    cfg.role = role;
    cfg.position = position;
    tail_role = (role == RoleTail);
    head_role_now = (position == 0);
    filler_ok = !exact;
    cfg.enable = 1'b1;
    start = cycle + Base;
    for (int i = 0; i < steps.size(); i++) begin
      build_step(steps[i], start + i * StepCycles, head_role_now, exact);
    end
  endtask

  // Outside the exact phases a step either leaves whole or is dropped whole,
  // and min_whole is the number of steps that the cascade rules keep
  task automatic finish_phase(input string name, input int unsigned steps, input bit exact,
                              input bit expect_ovf, input bit expect_alone, input bit expect_drop,
                              input int unsigned min_whole = 0);
    int unsigned errors_at_start;
    int unsigned whole;
    errors_at_start = errors;
    repeat (steps * StepCycles + 3 * Base) @(negedge clk);
    whole = 0;
    foreach (step_keys[i]) begin
      int unsigned n;
      n = 0;
      for (int j = 0; j < NumBeats; j++)
      if (seen.exists(step_keys[i] + j)) n += seen[step_keys[i]+j];
      if (n == NumBeats) whole++;
      else if (n != 0 || exact) begin
        errors++;
        $display("%s: step %h carried %0d beats", name, step_keys[i], n);
      end
    end
    if (exact) begin
      if (got_sat != exp_sat || got_tag_err != exp_tag_err || got_beat_err != exp_beat_err ||
          got_bank_err != exp_bank_err || got_skew_ovf != 0 || got_alone < exp_alone_min || got_alone > exp_alone ||
          got_step_drop != 0 || got_degraded_step != exp_degraded_step) begin
        errors++;
        $display(
            "%s: counts sat %0d/%0d tag %0d/%0d beat %0d/%0d bank %0d/%0d ovf %0d alone %0d/%0d-%0d drop %0d degraded %0d/%0d",
            name, got_sat, exp_sat, got_tag_err, exp_tag_err, got_beat_err, exp_beat_err,
            got_bank_err, exp_bank_err, got_skew_ovf, got_alone, exp_alone_min, exp_alone,
            got_step_drop, got_degraded_step, exp_degraded_step);
      end
      if (got_cal_err < exp_cal_err_min || got_cal_err > exp_cal_err) begin
        errors++;
        $display("%s: %0d calibration set mismatches counted, expected %0d to %0d", name,
                 got_cal_err, exp_cal_err_min, exp_cal_err);
      end
    end else begin
      // At most one count per output step, and one at least once a split step pairs
      if (cal_split ? (got_cal_err == 0 || got_cal_err > steps) : (got_cal_err != 0)) begin
        errors++;
        $display("%s: %0d calibration set mismatches counted", name, got_cal_err);
      end
      if (expect_ovf && got_skew_ovf == 0) begin
        errors++;
        $display("%s: no skew overflow counted", name);
      end
      if (expect_alone && got_alone == 0) begin
        errors++;
        $display("%s: no local_alone counted", name);
      end
      if (expect_drop && got_step_drop == 0) begin
        errors++;
        $display("%s: no step drop counted", name);
      end
      if (whole < min_whole) begin
        errors++;
        $display("%s: %0d steps whole, at least %0d expected", name, whole, min_whole);
      end
    end
    $display(
        "%-28s steps %0d whole %0d sat %0d tag %0d beat %0d bank %0d cal %0d ovf %0d alone %0d drop %0d degraded %0d : %s",
        name, steps, whole, got_sat, got_tag_err, got_beat_err, got_bank_err, got_cal_err,
        got_skew_ovf, got_alone, got_step_drop, got_degraded_step,
        (errors == errors_at_start) ? "ok" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // Disable with a beat held on the cascade output
  // ---------------------------------------------------------------------------
  typedef enum int {
    CutHold,
    CutEnableAgain,
    CutReset
  } cut_e;

  localparam int unsigned CutFrame = 1000;
  localparam int unsigned CutStep = 41;

  // Steps 40 to 43 run on position 1. ENABLE clears in the cycle in which beat
  // cut_beat of step 41 is shown with TREADY low, and TREADY stays low for
  // hold cycles. The ENABLE is set again, or the reset applied, after
  // action_after cycles.
  task automatic cut_case(input string name, input int unsigned cut_beat, input int unsigned hold,
                          input cut_e kind, input int unsigned action_after);
    step_t steps[$];
    int unsigned errors_at_start;
    int unsigned waited;
    int unsigned got[4];
    int unsigned want[4];
    logic [CascTdataW+CascTuserW:0] cut_word;
    gdb_ctag_t tag;
    bit after_transfer;
    bit valid_after;
    errors_at_start = errors;
    steps.delete();
    for (int i = 0; i < 4; i++) steps.push_back(plain_step(CutFrame, CutStep - 1 + i));
    run_phase(name, steps, RoleMid, 1, 1);

    // Wait for the beat on the port, then stall and disable in the same cycle
    waited = 0;
    forever begin
      @(negedge clk);
      #0.1;
      tag = gdb_ctag_t'(out_tuser);
      if (out_tvalid && tag.step == CutStep && tag.beat == cut_beat) break;
      waited++;
      if (waited > 4 * StepCycles) begin
        errors++;
        $display("%s: beat %0d of step %0d never shown", name, cut_beat, CutStep);
        return;
      end
    end
    hold_low = 1'b1;
    out_tready = 1'b0;
    cfg.enable = 1'b0;
    cut_word = {out_tlast, out_tuser, out_tdata};

    after_transfer = 1'b0;
    valid_after = 1'b0;
    for (int unsigned c = 1; c < hold + 2 * StepCycles; c++) begin
      @(negedge clk);
      #0.1;
      if (c == action_after && kind == CutEnableAgain) cfg.enable = 1'b1;
      if (c == action_after && kind == CutReset) begin
        rst_n = 1'b0;
        #0.1;
        if (out_tvalid) begin
          errors++;
          $display("%s: TVALID still high under reset", name);
        end
        repeat (4) @(negedge clk);
        rst_n = 1'b1;
        hold_low = 1'b0;
        break;
      end
      if (c == hold) begin
        hold_low   = 1'b0;
        out_tready = 1'b1;
      end
      if (c < hold && (!out_tvalid || {out_tlast, out_tuser, out_tdata} !== cut_word)) begin
        errors++;
        $display("%s: held beat lost %0d cycles after the disable", name, c);
        break;
      end
      if (c > hold) after_transfer = 1'b1;
      if (after_transfer && out_tvalid && !cfg.enable) valid_after = 1'b1;
    end
    if (valid_after) begin
      errors++;
      $display("%s: TVALID raised again while disabled", name);
    end

    // Beats of each step: whole before the cut, up to the cut beat in the cut
    // step, none after it, and the step after a new enable whole again
    want[0] = NumBeats;
    want[1] = (kind == CutReset) ? cut_beat : cut_beat + 1;
    want[2] = 0;
    want[3] = (kind == CutEnableAgain) ? NumBeats : 0;
    for (int i = 0; i < 4; i++) begin
      key_t first;
      first  = make_key(CascFrameW'(CutFrame), StepW'(CutStep - 1 + i), 0);
      got[i] = 0;
      for (int unsigned j = 0; j < NumBeats; j++) begin
        int unsigned n;
        n = seen.exists(first + j) ? seen[first+j] : 0;
        if (n > 1 || (n == 1 && j >= want[i])) begin
          errors++;
          $display("%s: step %0d beat %0d seen %0d times", name, CutStep - 1 + i, j, n);
        end
        got[i] += n;
      end
      if (got[i] != want[i]) begin
        errors++;
        $display("%s: step %0d carried %0d beats, expected %0d", name, CutStep - 1 + i, got[i],
                 want[i]);
      end
    end
    if (stale_beats != ((kind == CutReset) ? 0 : 1)) begin
      errors++;
      $display("%s: %0d beats taken after the disable cycle", name, stale_beats);
    end
    $display("%-28s cut at beat %0d, held %0d cycles, steps %0d/%0d/%0d/%0d : %s", name, cut_beat,
             hold, got[0], got[1], got[2], got[3], (errors == errors_at_start) ? "ok" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // Enable again with the upstream in mid-step
  // ---------------------------------------------------------------------------
  localparam int unsigned ReFrame = 1400;

  // Steps 0 to 3 run on position 1 and the tile is disabled between the end
  // of step 0 and step 1, while the upstream keeps sending. It is enabled
  // again at local beat 600 of step 1, or, with local_whole, 10 cycles before
  // local beat 0 of step 1 while the upstream leads by 64 beats. The partial
  // upstream step counts one beat error, none of its beats pairs, and its
  // local beats leave alone uncounted because the upstream discards the step.
  task automatic reenable_case(input string name, input bit local_whole);
    step_t steps[$];
    step_t s;
    int unsigned errors_at_start;
    int unsigned start;
    int unsigned got[4];
    int unsigned want[4];
    errors_at_start = errors;
    steps.delete();
    for (int i = 0; i < 4; i++) begin
      s = plain_step(ReFrame + int'(local_whole), i);
      if (i == 1 && local_whole) s.skew = -64;
      steps.push_back(s);
    end
    run_phase(name, steps, RoleMid, 1, 1);
    start = cycle + Base;

    // Step 1 never pairs, and leaves whole only when its local beat 0 is taken
    for (int unsigned j = 0; j < NumBeats; j++) begin
      key_t key;
      key = make_key(CascFrameW'(ReFrame + int'(local_whole)), StepW'(1), j);
      ref_up.delete(key);
      ref_mode[key] = ModeAlone;
    end
    exp_beat_err = 1;

    // Disable in the gap after step 0, enable again inside step 1
    while (cycle < start + NumBeats + 50) @(negedge clk);
    cfg.enable = 1'b0;
    while (cycle < start + (local_whole ? StepCycles - 10 : StepCycles + 600)) @(negedge clk);
    cfg.enable = 1'b1;
    repeat (3 * StepCycles + 3 * Base) @(negedge clk);

    want = '{NumBeats, local_whole ? NumBeats : 0, NumBeats, NumBeats};
    for (int i = 0; i < 4; i++) begin
      key_t first;
      first  = make_key(CascFrameW'(ReFrame + int'(local_whole)), StepW'(i), 0);
      got[i] = 0;
      for (int unsigned j = 0; j < NumBeats; j++) begin
        if (seen.exists(first + j)) got[i] += seen[first+j];
      end
      if (got[i] != want[i]) begin
        errors++;
        $display("%s: step %0d carried %0d beats, expected %0d", name, i, got[i], want[i]);
      end
    end
    if (got_beat_err != exp_beat_err || got_tag_err != 0 || got_skew_ovf != 0 ||
        got_step_drop != 0 || got_bank_err != 0 || got_sat != exp_sat || got_alone != 0) begin
      errors++;
      $display("%s: counts beat %0d/%0d tag %0d ovf %0d drop %0d bank %0d sat %0d/%0d alone %0d/0",
               name, got_beat_err, exp_beat_err, got_tag_err, got_skew_ovf, got_step_drop,
               got_bank_err, got_sat, exp_sat, got_alone);
    end
    $display("%-28s steps %0d/%0d/%0d/%0d beat %0d alone %0d : %s", name, got[0], got[1], got[2],
             got[3], got_beat_err, got_alone, (errors == errors_at_start) ? "ok" : "FAIL");
  endtask

  initial begin
    step_t steps[$];
    step_t s;
    int older_skews[2];
    int unsigned next_beats[4];
    cfg = '0;
    local_valid = 1'b0;
    in_tvalid = 1'b0;
    out_tready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Skew both ways up to 64 cycles, short backpressure bursts
    steps.delete();
    begin
      int skews[6];
      skews = '{-64, -40, 0, 17, 64, -1};
      for (int i = 0; i < 6; i++) begin
        s = plain_step(100, 10 + i);
        s.skew = skews[i];
        s.up_degraded = (i == 3);
        steps.push_back(s);
      end
    end
    run_phase("skew", steps, RoleMid, 1, 1);
    finish_phase("skew 64 either way", steps.size(), 1, 0, 0, 0);

    // Downstream backpressure bursts within the skew budget
    steps.delete();
    for (int i = 0; i < 4; i++) begin
      s = plain_step(150, 20 + i);
      s.skew = (i % 2 == 0) ? -10 : 10;
      steps.push_back(s);
    end
    run_phase("bursts", steps, RoleMid, 1, 1);
    bursts = 1;
    finish_phase("backpressure bursts", steps.size(), 1, 0, 0, 0);

    // Faults in the middle of a step, bank mismatch
    steps.delete();
    s = plain_step(200, 0);
    steps.push_back(s);
    s = plain_step(200, 1);
    s.fault = FaultWrongFrame;
    s.fault_beat = 500;
    s.skew = -30;
    steps.push_back(s);
    s = plain_step(200, 2);
    s.fault = FaultMissing;
    s.fault_beat = 400;
    s.skew = 30;
    steps.push_back(s);
    s = plain_step(200, 3);
    s.fault = FaultExtra;
    s.fault_beat = 700;
    steps.push_back(s);
    s = plain_step(200, 4);
    s.up_bank = 1'b1;
    steps.push_back(s);
    s = plain_step(200, 5);
    s.fault = FaultWrongFrame;
    s.fault_beat = 1151;
    steps.push_back(s);
    s = plain_step(200, 6);
    s.fault = FaultExtra;
    s.fault_beat = NumBeats - 1;
    steps.push_back(s);
    s = plain_step(200, 7);
    steps.push_back(s);
    run_phase("faults", steps, RoleMid, 3, 1);
    finish_phase("wrong tag, missing, extra", steps.size(), 1, 0, 0, 0);

    // Announcement held past a bad step, cleared at the next frame
    steps.delete();
    for (int i = 252; i < 256; i++) begin
      s = plain_step(300, i);
      s.up_swap = 1'b1;
      s.up_swap_bank = 1'b1;
      if (i == 253) begin
        s.fault = FaultWrongFrame;
        s.fault_beat = 0;
      end
      if (i == 254) begin
        s.fault = FaultMissing;
        s.fault_beat = 5;
      end
      steps.push_back(s);
    end
    s = plain_step(301, 0);
    steps.push_back(s);
    run_phase("announce", steps, RoleMid, 2, 1);
    finish_phase("announcement past bad steps", steps.size(), 1, 0, 0, 0);

    // One bad upstream beat opens step 252: the later announcing steps latch
    steps.delete();
    for (int i = 251; i < 256; i++) begin
      s = plain_step(16'hFFFF, i);
      s.up_swap = (i >= 252);
      s.up_swap_bank = 1'b1;
      s.skew = (i % 2 == 0) ? 20 : -20;
      if (i == 252) begin
        s.fault = FaultWrongFrame;
        s.fault_beat = 0;
      end
      steps.push_back(s);
    end
    s = plain_step(16'h0000, 0);
    steps.push_back(s);
    s = plain_step(16'h0000, 1);
    steps.push_back(s);
    run_phase("announce 252", steps, RoleTail, 1, 1);
    finish_phase("bad beat in step 252", steps.size(), 1, 0, 0, 0);
    if (!ann_valid && announce.valid) begin
      errors++;
      $display("announcement kept into the next frame");
    end

    // Only step 255 announces: latched from its first paired beat
    steps.delete();
    for (int i = 253; i < 256; i++) begin
      s = plain_step(305, i);
      s.up_swap = (i == 255);
      s.up_swap_bank = 1'b1;
      steps.push_back(s);
    end
    s = plain_step(306, 0);
    steps.push_back(s);
    run_phase("announce 255", steps, RoleMid, 3, 1);
    finish_phase("announcement from step 255", steps.size(), 1, 0, 0, 0);

    // A swap flag on a step before 252 is neither latched nor forwarded
    steps.delete();
    for (int i = 100; i < 102; i++) begin
      s = plain_step(310, i);
      s.up_swap = 1'b1;
      s.up_swap_bank = 1'b1;
      steps.push_back(s);
    end
    run_phase("early swap", steps, RoleMid, 1, 1);
    finish_phase("swap flag outside 252 to 255", steps.size(), 1, 0, 0, 0);

    // Local-only beats of an announcing step with its upstream missing
    steps.delete();
    for (int i = 252; i < 256; i++) begin
      s = plain_step(320, i);
      s.up_swap = 1'b1;
      s.up_swap_bank = 1'b0;
      if (i == 253) begin
        s.fault = FaultMissing;
        s.fault_beat = 2;
      end
      steps.push_back(s);
    end
    run_phase("local only", steps, RoleMid, 2, 1);
    finish_phase("announcement on local-only beats", steps.size(), 1, 0, 0, 0);
    if (alone_swaps < NumBeats - 3) begin
      errors++;
      $display("local only: %0d local-only beats with the swap flag", alone_swaps);
    end

    // Filler beats after a downstream stall carry the announcement
    steps.delete();
    for (int i = 252; i < 256; i++) begin
      s = plain_step(330, i);
      s.up_swap = 1'b1;
      s.up_swap_bank = 1'b1;
      steps.push_back(s);
    end
    s = plain_step(331, 0);
    steps.push_back(s);
    run_phase("filler", steps, RoleMid, 1, 0);
    stall_from = cycle + Base + 1600;
    stall_to   = cycle + Base + 1600 + 2 * StepCycles;
    // Steps 2 and 3 start in the stall with the local FIFO full and may drop.
    // Step 1 was admitted and is completed with filler beats.
    finish_phase("announcement on filler beats", steps.size(), 0, 0, 0, 1, 3);
    if (filler_swaps == 0) begin
      errors++;
      $display("filler: no filler beat carried the swap flag");
    end

    // Head: its own swap bits pass and hold to the end of the frame
    steps.delete();
    for (int i = 253; i < 256; i++) begin
      s = plain_step(340, i);
      s.loc_swap = 1'b1;
      steps.push_back(s);
    end
    s = plain_step(341, 0);
    steps.push_back(s);
    run_phase("head announces", steps, RoleHead, 0, 1);
    finish_phase("head announcement", steps.size(), 1, 0, 0, 0);

    // Tail: sums to the switch port, degraded steps counted
    steps.delete();
    s = plain_step(400, 7);
    steps.push_back(s);
    s = plain_step(400, 8);
    s.fault = FaultMissing;
    s.fault_beat = 1000;
    steps.push_back(s);
    s = plain_step(400, 9);
    s.up_degraded = 1'b1;
    s.skew = -64;
    steps.push_back(s);
    s = plain_step(400, 10);
    s.skew = 64;
    steps.push_back(s);
    run_phase("tail", steps, RoleTail, 3, 1);
    finish_phase("tail", steps.size(), 1, 0, 0, 0);

    // Head: upstream ignored
    steps.delete();
    s = plain_step(500, 0);
    steps.push_back(s);
    s = plain_step(500, 1);
    s.loc_swap = 1'b1;
    steps.push_back(s);
    run_phase("head", steps, RoleHead, 0, 1);
    finish_phase("head", steps.size(), 1, 0, 0, 0);

    // Upstream leads by more than the FIFO
    steps.delete();
    for (int i = 0; i < 3; i++) begin
      s = plain_step(600, i);
      s.skew = (i == 1) ? -120 : -20;
      steps.push_back(s);
    end
    // Without a downstream stall no step drops
    run_phase("overflow", steps, RoleMid, 1, 0);
    finish_phase("upstream overflow", steps.size(), 0, 1, 0, 0, steps.size());

    // Upstream late by more than the FIFO
    steps.delete();
    for (int i = 0; i < 3; i++) begin
      s = plain_step(700, i);
      s.skew = (i == 1) ? 110 : 20;
      steps.push_back(s);
    end
    run_phase("alone", steps, RoleMid, 1, 0);
    finish_phase("local alone", steps.size(), 0, 0, 1, 0, steps.size());

    // Upstream absent for a step
    steps.delete();
    s = plain_step(800, 0);
    steps.push_back(s);
    s = plain_step(800, 1);
    s.fault = FaultAbsent;
    steps.push_back(s);
    s = plain_step(800, 2);
    steps.push_back(s);
    run_phase("absent", steps, RoleMid, 1, 0);
    finish_phase("upstream absent", steps.size(), 0, 0, 1, 0, steps.size());

    // Downstream stall past the local FIFO
    steps.delete();
    for (int i = 0; i < 5; i++) begin
      s = plain_step(900, i);
      steps.push_back(s);
    end
    run_phase("stall", steps, RoleMid, 1, 0);
    stall_from = cycle + Base + 600;
    stall_to   = cycle + Base + 600 + 3 * StepCycles;
    // Steps 1 to 3 start in the stall and may drop, step 0 is completed
    finish_phase("downstream stall", steps.size(), 0, 0, 0, 1, 2);

    // An upstream step cut by a disable upstream, seen by a tail
    steps.delete();
    s = plain_step(950, 0);
    steps.push_back(s);
    s = plain_step(950, 1);
    s.fault = FaultCut;
    s.fault_beat = 700;
    steps.push_back(s);
    s = plain_step(950, 2);
    steps.push_back(s);
    s = plain_step(950, 3);
    s.fault = FaultCut;
    s.fault_beat = 1;
    steps.push_back(s);
    s = plain_step(950, 4);
    steps.push_back(s);
    run_phase("cut upstream", steps, RoleTail, 2, 1);
    finish_phase("upstream step cut short", steps.size(), 1, 0, 0, 0);

    // Upstream cut, silent for two steps, then back ahead of the local stream.
    // The local beats leave on time once the cut step has waited the limit,
    // and the returning step pairs whole.
    steps.delete();
    s = plain_step(960, 0);
    steps.push_back(s);
    s = plain_step(960, 1);
    s.fault = FaultCut;
    s.fault_beat = 300;
    steps.push_back(s);
    for (int i = 2; i < 4; i++) begin
      s = plain_step(960, i);
      s.fault = FaultAbsent;
      s.late_limit = LateLimit;
      steps.push_back(s);
    end
    for (int i = 4; i < 6; i++) begin
      s = plain_step(960, i);
      s.skew = -40;
      s.late_limit = LateLimit;
      steps.push_back(s);
    end
    run_phase("silent upstream", steps, RoleMid, 1, 1);
    finish_phase("upstream silent after a cut", steps.size(), 1, 0, 0, 0);

    // A cut close to the end of a step: the upstream was heard less than 256
    // cycles before the next step, so its beat 0 waits once more, and only
    // the second silent step leaves on time
    steps.delete();
    s = plain_step(965, 0);
    steps.push_back(s);
    s = plain_step(965, 1);
    s.fault = FaultCut;
    s.fault_beat = 1120;
    steps.push_back(s);
    s = plain_step(965, 2);
    s.fault = FaultAbsent;
    steps.push_back(s);
    s = plain_step(965, 3);
    s.fault = FaultAbsent;
    s.late_limit = LateLimit;
    steps.push_back(s);
    s = plain_step(965, 4);
    s.skew = -20;
    steps.push_back(s);
    run_phase("late cut", steps, RoleMid, 1, 1);
    finish_phase("cut near the end of a step", steps.size(), 1, 0, 0, 0);

    // Upstream back behind the local stream: the beats that reach the head
    // before its first beat is taken leave alone
    steps.delete();
    s = plain_step(970, 0);
    steps.push_back(s);
    s = plain_step(970, 1);
    s.fault = FaultCut;
    s.fault_beat = 900;
    steps.push_back(s);
    s = plain_step(970, 2);
    s.fault = FaultAbsent;
    s.late_limit = LateLimit;
    steps.push_back(s);
    s = plain_step(970, 3);
    s.skew = 40;
    s.either_beats = 48;
    steps.push_back(s);
    s = plain_step(970, 4);
    s.skew = 40;
    steps.push_back(s);
    run_phase("late return", steps, RoleTail, 2, 1);
    finish_phase("upstream back behind local", steps.size(), 1, 0, 0, 0);

    // A whole upstream step of an older frame, then the upstream behind and
    // ahead within the skew. The backlog of the older step clears in the
    // step gap, and the next step's first beat still waits for its upstream.
    older_skews = '{40, -40};
    foreach (older_skews[k]) begin
      steps.delete();
      for (int i = 0; i < 4; i++) begin
        s = plain_step(990 + k, i);
        if (i == 1) s.fault = FaultOlder;
        if (i >= 2) s.skew = older_skews[k];
        steps.push_back(s);
      end
      run_phase("older", steps, RoleMid, 3, 1);
      finish_phase($sformatf("older step, skew %0d", older_skews[k]), steps.size(), 1, 0, 0, 0);
    end

    // One upstream beat of step 1 carries step 2, with the upstream half the
    // skew behind. Only the rest of step 1 is discarded, and the local beats
    // of step 2 wait at the head for their upstream and pair whole.
    next_beats = '{1, 2, NumBeats / 2, NumBeats - 1};
    foreach (next_beats[k]) begin
      steps.delete();
      for (int i = 0; i < 4; i++) begin
        s = plain_step(1010 + k, i);
        s.skew = int'(SkewDepth / 2);
        if (i == 1) begin
          s.fault = FaultNextStep;
          s.fault_beat = next_beats[k];
        end
        steps.push_back(s);
      end
      run_phase("next step tag", steps, RoleMid, 1, 1);
      finish_phase($sformatf("beat %0d of the next step", next_beats[k]), steps.size(), 1, 0, 0, 0);
    end

    // Upstream beats 1 and 2 of step 1 carry the same wrong tag, with the
    // upstream half the skew behind. Beat 0 pairs and the rest of step 1
    // leaves alone, uncounted. With the tag of step 2 the upstream discards
    // step 2 as well until its beat 0 is taken, so the first local beats of
    // step 2 may leave alone.
    for (int k = 0; k < 2; k++) begin
      steps.delete();
      for (int i = 0; i < 4; i++) begin
        s = plain_step(1020 + k, i);
        s.skew = int'(SkewDepth / 2);
        if (i == 1) s.fault = (k == 0) ? FaultTwoFrame : FaultTwoStep;
        if (i == 2 && k == 1) s.either_beats = 48;
        steps.push_back(s);
      end
      run_phase("beats 1 and 2 tag", steps, RoleMid, 1, 1);
      finish_phase(k == 0 ? "beats 1 and 2 of another frame" : "beats 1 and 2 of the next step",
                   steps.size(), 1, 0, 0, 0);
    end

    // The upstream stops after beat 9 of step 10 and sends beat 0 of step 12
    // next. It meets local beat 10, two steps ahead of it, and is discarded,
    // so beat 10 waits out the limit and every later local beat counts.
    steps.delete();
    s = plain_step(980, 10);
    s.fault = FaultCut;
    s.fault_beat = 10;
    steps.push_back(s);
    s = plain_step(980, 11);
    s.fault = FaultAbsent;
    steps.push_back(s);
    s = plain_step(980, 12);
    s.fault = FaultCut;
    s.fault_beat = 1;
    s.skew = 10 - 2 * int'(StepCycles);
    steps.push_back(s);
    run_phase("two steps ahead", steps, RoleMid, 1, 1);
    begin
      key_t ahead;
      ahead = make_key(CascFrameW'(980), StepW'(12), 0);
      ref_up.delete(ahead);
      ref_mode[ahead] = ModeAlone;
      // No upstream beat 0 follows step 12, so only the cut of step 10 counts
      exp_beat_err--;
      exp_alone++;
      exp_alone_min++;
    end
    finish_phase("upstream two steps ahead", steps.size(), 1, 0, 0, 0);

    // A step cut short, then a beat 0 with TLAST: one beat error for each step
    steps.delete();
    s = plain_step(985, 0);
    s.fault = FaultCut;
    s.fault_beat = 700;
    steps.push_back(s);
    s = plain_step(985, 1);
    s.fault = FaultLastFirst;
    steps.push_back(s);
    s = plain_step(985, 2);
    steps.push_back(s);
    run_phase("TLAST on beat 0", steps, RoleMid, 1, 1);
    finish_phase("TLAST on beat 0 after a cut", steps.size(), 1, 0, 0, 0);

    // Calibration sets split across a frame start. The upstream tile adopts
    // a frame early, then the local tile adopts and the upstream misses it.
    // Split steps count once, the broken one only while it still pairs.
    steps.delete();
    for (int i = 253; i < 256; i++) begin
      s = plain_step(1099, i);
      s.up_cal = (i >= 254);
      s.up_swap = (i >= 254);
      s.up_swap_bank = 1'b1;
      if (i == 255) s.skew = -30;
      steps.push_back(s);
    end
    for (int i = 0; i < 5; i++) begin
      s = plain_step(1100, i);
      s.loc_cal = 1'b1;
      s.up_cal = (i == 0 || i == 4);
      if (i == 1) begin
        s.fault = FaultMissing;
        s.fault_beat = 400;
        s.skew = 30;
      end
      if (i == 2) s.up_degraded = 1'b1;
      if (i == 3) begin
        s.fault = FaultWrongFrame;
        s.fault_beat = 0;
      end
      steps.push_back(s);
    end
    run_phase("calibration set", steps, RoleMid, 2, 1);
    finish_phase("calibration set split", steps.size(), 1, 0, 0, 0);

    // Every pairing of set bits at the tail, with the largest skews
    steps.delete();
    for (int i = 0; i < 4; i++) begin
      s = plain_step(1200, 20 + i);
      s.loc_cal = (i >= 2);
      s.up_cal = (i == 1 || i == 2);
      s.skew = (i % 2 == 0) ? -64 : 64;
      steps.push_back(s);
    end
    run_phase("calibration set, tail", steps, RoleTail, 3, 1);
    finish_phase("calibration set at the tail", steps.size(), 1, 0, 0, 0);

    // Filler beats of a split step after a downstream stall keep the local set
    steps.delete();
    for (int i = 0; i < 5; i++) begin
      s = plain_step(1300, i);
      s.loc_cal = 1'b1;
      steps.push_back(s);
    end
    run_phase("calibration set, filler", steps, RoleMid, 1, 0);
    stall_from = cycle + Base + 1600;
    stall_to   = cycle + Base + 1600 + 2 * StepCycles;
    finish_phase("calibration set on fillers", steps.size(), 0, 0, 0, 1, 3);
    if (filler_beats == 0) begin
      errors++;
      $display("calibration set, filler: no filler beat seen");
    end

    // Disable with the downstream TREADY low
    cut_case("disable mid-step", 600, 40, CutHold, 0);
    cut_case("disable on the TLAST beat", NumBeats - 1, 40, CutHold, 0);
    cut_case("disable on beat 0", 0, 3, CutHold, 0);
    cut_case("disable, TREADY low long", 10, 5000, CutHold, 0);
    cut_case("enable again while held", 600, 1500, CutEnableAgain, 1000);
    cut_case("reset while held", 300, 100, CutReset, 20);

    // Enable again while the upstream is in the middle of a step
    reenable_case("enable in mid-step", 1'b0);
    reenable_case("enable, upstream ahead", 1'b1);

    $display("upstream TREADY: %0d cycles high, %0d upstream beats shown while disabled, %0d wrong",
             ready_high_cycles, ready_refused_beats, ready_errors);
    errors += ready_errors;
    if (ready_high_cycles == 0 || ready_refused_beats == 0) begin
      errors++;
      $display("UPSTREAM TREADY check never saw both values");
    end
    $display("csc: %0d beats checked, %0d errors", beats_out, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
