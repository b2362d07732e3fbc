// -----------------------------------------------------------------------------
// tb_gdb_bfm.sv : beamformer smoke test
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_bfm;
  import gdb_pkg::*;

  localparam int unsigned Bins = 1 << SubW;
  localparam int unsigned Loaded = 96;
  localparam longint MaxMag = (longint'(1) << (CascW - 1)) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  gdb_cfg_t cfg;
  gdb_cfg_t dut_cfg;
  logic rdy_valid;
  gdb_ctrn_rdy_t rdy;
  logic rd_valid;
  gdb_ctrn_rd_t rd;
  gdb_ctrn_data_t rd_data;
  gdb_tbl_wr_t tbl;
  logic beat_valid;
  gdb_beat_t beat;
  gdb_bfm_evt_t evt;
  gdb_ded_log_t ded_log;
  gdb_sched_t sched;
  gdb_announce_t announce;
  gdb_bfm_pos_t pos;
  gdb_sched_evt_t sched_evt;

  always #1.5625 clk = !clk;

  always_comb begin
    dut_cfg        = cfg;
    dut_cfg.enable = enable;
  end

  gdb_bfm u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (dut_cfg),
      .rdy_valid_i (rdy_valid),
      .rdy_i       (rdy),
      .rd_valid_o  (rd_valid),
      .rd_o        (rd),
      .rd_data_i   (rd_data),
      .tbl_i       (tbl),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .sched_i     (sched),
      .announce_i  (announce),
      .pos_o       (pos),
      .sched_evt_o (sched_evt),
      .evt_o       (evt),
      .ded_log_o   (ded_log),
      .scrub_req_i ('0),
      .scrub_rsp_o ()
  );

  // ---------------------------------------------------------------------------
  // Hsiao code written from the fixed-point datapath document
  // ---------------------------------------------------------------------------
  int unsigned columns[56];

  function automatic void make_columns();
    int unsigned n;
    n = 0;
    for (int weight = 3; weight <= 5; weight += 2)
    for (int value = 0; value < 128; value++)
    if ($countones(value) == weight && n < 56) begin
      columns[n] = value;
      n++;
    end
  endfunction

  function automatic logic [63:0] encode(input logic [63:0] data, input int unsigned width);
    logic [6:0] check;
    check = '0;
    for (int d = 0; d < width; d++) if (data[d]) check ^= 7'(columns[d]);
    return data | (64'(check) << width);
  endfunction

  // ---------------------------------------------------------------------------
  // Corner-turn model: X[half][element][sub-channel]
  // ---------------------------------------------------------------------------
  gdb_cplx18_t xmem[2][NumElem][Bins];
  gdb_ctrn_rd_t rd_pipe[CtrnRdLat];
  logic rd_valid_pipe[CtrnRdLat];

  always @(posedge clk) begin
    rd_pipe[0] <= rd;
    rd_valid_pipe[0] <= rd_valid;
    for (int d = 1; d < CtrnRdLat; d++) begin
      rd_pipe[d] <= rd_pipe[d-1];
      rd_valid_pipe[d] <= rd_valid_pipe[d-1];
    end
  end

  always_comb begin
    for (int q = 0; q < NumPipes; q++)
    for (int e = 0; e < NumElem; e++)
    rd_data[q][e] = rd_valid_pipe[CtrnRdLat-1] ?
            xmem[rd_pipe[CtrnRdLat-1].half][e][rd_pipe[CtrnRdLat-1].sub[q]] : 'x;
  end

  // ---------------------------------------------------------------------------
  // Tables as written, and the injected faults
  // ---------------------------------------------------------------------------
  gdb_map_t map_ref[2][NumSlots];
  int unsigned map_fault[2][NumSlots];
  gdb_cplx16_t wgt_ref[2][NumSlots][NumElem];
  int unsigned wgt_fault[2][NumSlots][NumElem];
  int unsigned errors = 0;
  int unsigned exp_wgt_sec, exp_wgt_ded, exp_map_sec, exp_map_ded, exp_sat;
  int unsigned got_wgt_sec, got_wgt_ded, got_map_sec, got_map_ded, got_sat, got_logs;

  function automatic logic [63:0] corrupt(input logic [63:0] code, input int unsigned faults,
                                          input int unsigned width);
    int unsigned a, b;
    a = $urandom_range(width - 1, 0);
    b = (a + 1 + $urandom_range(width - 2, 0)) % width;
    if (faults >= 1) code[a] = !code[a];
    if (faults >= 2) code[b] = !code[b];
    return code;
  endfunction

  task automatic write_table(input gdb_tbl_target_e target, input logic bank,
                             input int unsigned slot, input int unsigned sel,
                             input logic [TblDataW-1:0] data);
    @(negedge clk);
    tbl        = '0;
    tbl.valid  = 1'b1;
    tbl.target = target;
    tbl.bank   = bank;
    tbl.addr   = TblAddrW'(slot);
    tbl.sel    = TblSelW'(sel);
    tbl.data   = data;
    @(negedge clk);
    tbl = '0;
  endtask

  // Sweep writes over every address clear both banks
  task automatic sweep_tables();
    for (int a = 0; a < NumBeats; a++) begin
      @(negedge clk);
      tbl       = '0;
      tbl.valid = 1'b1;
      tbl.sweep = 1'b1;
      tbl.addr  = TblAddrW'(a);
    end
    @(negedge clk);
    tbl = '0;
  endtask

  task automatic load_bank(input logic bank);
    for (int slot = 0; slot < NumSlots; slot++) begin
      map_ref[bank][slot]   = '0;
      map_fault[bank][slot] = 0;
      for (int e = 0; e < NumElem; e++) begin
        wgt_ref[bank][slot][e]   = '0;
        wgt_fault[bank][slot][e] = 0;
      end
    end
    for (int n = 0; n < Loaded; n++) begin
      int unsigned slot;
      gdb_map_t m;
      slot = (n < Loaded / 2) ? n : NumSlots - Loaded + n;
      m = gdb_map_t'($urandom);
      m.valid = (n % 9 != 4);
      m.user_sub = (n % 5 == 0) ? SubW'(Bins - 1) : SubW'($urandom);
      m.bin = BinW'($urandom);
      map_ref[bank][slot] = m;
      map_fault[bank][slot] = (n % 17 == 5) ? 1 : (n % 23 == 7) ? 2 : 0;
      write_table(TblMap, bank, slot, 0, TblDataW'(corrupt(
                  encode(64'(m), MapDataW), map_fault[bank][slot], MapCodeW)));
      for (int e = 0; e < NumElem; e++) begin
        gdb_cplx16_t w;
        w.i = WgtW'($urandom);
        w.q = WgtW'($urandom);
        if (n % 11 == 3) begin
          w.i = 16'sh7fff;
          w.q = 16'sh7fff;
        end
        wgt_ref[bank][slot][e] = w;
        wgt_fault[bank][slot][e] = ($urandom_range(40, 0) == 0) ?
            1 : ($urandom_range(40, 0) == 0) ? 2 : 0;
        write_table(TblWgt, bank, slot, e, TblDataW'(corrupt(
                    encode(64'(w), WgtDataW), wgt_fault[bank][slot][e], WgtCodeW)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected beat, fixed-point datapath section 5
  // ---------------------------------------------------------------------------
  function automatic longint rnd(input longint a, input int s);
    longint q, r;
    q = a >>> s;
    r = a - (q <<< s);
    if (r > (longint'(1) << (s - 1))) return q + 1;
    if (r < (longint'(1) << (s - 1))) return q;
    return q + (q & 1);
  endfunction

  function automatic longint sat(input longint a, inout int unsigned count);
    if (a > MaxMag) begin
      count++;
      return MaxMag;
    end
    if (a < -MaxMag) begin
      count++;
      return -MaxMag;
    end
    return a;
  endfunction

  // Expected tag of every step, in the order the steps are started
  typedef struct {
    logic                  cal;
    logic [CascFrameW-1:0] frame;
    logic [StepW-1:0]      step;
    logic                  half;
    logic                  bank;
    logic                  swap;
    logic                  swap_bank;
    logic                  degraded;
  } step_exp_t;

  step_exp_t exp_steps[$];
  step_exp_t cur;
  int unsigned beats_seen = 0;
  int unsigned first_beat_cycles[2];
  int unsigned rdy_cycles[2];
  int unsigned cycle = 0;
  logic step_bank;
  int unsigned step_index = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // About four times a passing run of 66,534 cycles
  localparam int unsigned WatchdogCycles = 270_000;
  `include "gdb_tb_watchdog.svh"

  // After a disable no beat may leave until the next ready pulse, and no
  // event from the second edge after the disable. since_cut counts the edges
  // after the last one that took the enable clear, -1 once a pulse is shown.
  int since_cut = -1;

  always @(posedge clk) begin
    if (rst_n && since_cut >= 0 && beat_valid) begin
      errors++;
      if (errors < 20) begin
        $display("CUT: beat %0d of step %0d %0d cycles after a disable", beat.tag.beat,
                 beat.tag.step, since_cut + 1);
      end
    end
    if (rst_n && since_cut >= 1 && evt != '0) begin
      errors++;
      if (errors < 20) $display("CUT: event %p %0d cycles after a disable", evt, since_cut + 1);
    end
    if (rst_n && !enable) since_cut = 0;
    else if (rdy_valid) since_cut = -1;
    else if (since_cut >= 0) since_cut++;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      got_wgt_sec += evt.wgt_sec;
      got_wgt_ded += evt.wgt_ded;
      got_map_sec += evt.map_sec;
      got_map_ded += evt.map_ded;
      got_sat += evt.sat;
      got_logs += ded_log.valid;
    end
    if (beat_valid) begin
      check_beat();
    end
  end

  task automatic check_beat();
    int unsigned b;
    b = beat.tag.beat;
    if (b == 0) begin
      if (step_index < 2) first_beat_cycles[step_index] = cycle;
      if (exp_steps.size() == 0) begin
        errors++;
        $display("UNEXPECTED STEP %p", beat.tag);
        cur = '{default: 'x};
      end else begin
        cur = exp_steps.pop_front();
      end
    end
    beats_seen++;
    if (beat.tag.bank !== cur.bank || beat.tag.swap !== cur.swap ||
        beat.tag.degraded !== cur.degraded || (cur.swap && beat.tag.swap_bank !== cur.swap_bank) ||
        beat.tag.frame !== cur.frame || beat.tag.step !== cur.step ||
        beat.tag.cal !== cur.cal) begin
      errors++;
      if (errors < 20) $display("TAG beat %0d: %p, expected %p", b, beat.tag, cur);
    end
    for (int q = 0; q < NumPipes; q++) begin
      int unsigned slot;
      gdb_map_t m;
      bit active;
      longint acc_i, acc_q;
      longint exp_i, exp_q;
      slot = 2 * b + q;
      m = map_ref[cur.bank][slot];
      active = m.valid && map_fault[cur.bank][slot] < 2;
      acc_i = 0;
      acc_q = 0;
      if (map_fault[cur.bank][slot] == 1) exp_map_sec++;
      if (map_fault[cur.bank][slot] == 2) exp_map_ded++;
      if (active) begin
        for (int e = 0; e < NumElem; e++) begin
          gdb_cplx18_t x;
          gdb_cplx16_t w;
          x = xmem[cur.half][e][m.user_sub];
          w = wgt_ref[cur.bank][slot][e];
          if (wgt_fault[cur.bank][slot][e] == 1) exp_wgt_sec++;
          if (wgt_fault[cur.bank][slot][e] == 2) begin
            exp_wgt_ded++;
            continue;
          end
          acc_i += longint'(x.i) * longint'(w.i) - longint'(x.q) * longint'(w.q);
          acc_q += longint'(x.i) * longint'(w.q) + longint'(x.q) * longint'(w.i);
        end
      end
      exp_i = sat(rnd(acc_i, BfmShift), exp_sat);
      exp_q = sat(rnd(acc_q, BfmShift), exp_sat);
      if (beat.data[q].i !== CascW'(exp_i) || beat.data[q].q !== CascW'(exp_q)) begin
        errors++;
        if (errors < 10)
          $display(
              "DATA slot %0d: got %0d,%0d exp %0d,%0d",
              slot,
              $signed(
                  beat.data[q].i
              ),
              $signed(
                  beat.data[q].q
              ),
              exp_i,
              exp_q
          );
      end
      if (beat.map[q].valid !== active || (active && (beat.map[q].user_sub !== m.user_sub ||
          beat.map[q].bin !== m.bin || beat.map[q].gain !== m.gain))) begin
        errors++;
        if (errors < 10) $display("MAP slot %0d", slot);
      end
    end
    if (b == NumBeats - 1) step_index++;
  endtask

  // ---------------------------------------------------------------------------
  // Commit scheduler reference, written from the decision point table
  // ---------------------------------------------------------------------------
  `include "gdb_disable_lib.svh"

  // The testbench plays gdb_cmd: one cycle after an outcome it disarms the
  // commit, and after a swap it makes the new bank active.
  logic ref_degraded = 1'b0;
  logic next_half = 1'b0;
  int unsigned sched_steps = 0;
  int unsigned stray_outcomes = 0;

  always @(posedge clk) begin
    if (rst_n && !sched_evt.step_start &&
        (sched_evt.swapped || sched_evt.cancelled || sched_evt.missed)) begin
      stray_outcomes++;
    end
  end

  // The set bit toggles at every frame start
  function automatic logic cal_of(input logic [FrameW-1:0] frame);
    return frame[0];
  endfunction

  // With cut_at set, the enable clears for off cycles cut_at + 2 cycles after
  // the step's first read
  task automatic sched_step(input logic [FrameW-1:0] frame, input int unsigned step,
                            input string name, input int cut_at = -1, input int off = 0);
    step_exp_t e;
    bit head, announced, armed_now, armed_past;
    bit swap, cancel, missed;
    logic bank;
    gdb_bfm_pos_t old_pos;

    head       = (cfg.position == 0);
    announced  = !head && announce.valid && announce.frame == CascFrameW'(frame - 1);
    armed_now  = sched.armed && sched.frame == frame;
    armed_past = sched.armed && $signed(sched.frame - frame) < 0;
    swap       = 1'b0;
    cancel     = 1'b0;
    missed     = 1'b0;
    if (step == 0) begin
      if (armed_now && head) begin
        swap = 1'b1;
      end else if (armed_now && announced && announce.bank == sched.bank) begin
        swap = 1'b1;
      end else if (armed_now && !announced) begin
        cancel = 1'b1;
      end else if (armed_now) begin
        cancel = 1'b1;
        missed = 1'b1;
      end else if (armed_past) begin
        cancel = 1'b1;
      end
      if (!armed_now && announced && announce.bank != cfg.active_bank) missed = 1'b1;
    end
    bank = swap ? sched.bank : cfg.active_bank;
    if (missed) ref_degraded = 1'b1;
    else if (step == 0 && announced && announce.bank == bank) ref_degraded = 1'b0;

    e.cal       = cal_of(frame);
    e.frame     = CascFrameW'(frame);
    e.step      = StepW'(step);
    e.half      = next_half;
    e.bank      = bank;
    e.swap      = head && sched.armed && step >= StepsPerFrame - AnnounceSteps &&
                  frame + 1 == sched.frame;
    e.swap_bank = sched.bank;
    e.degraded  = ref_degraded;
    exp_steps.push_back(e);

    // Ready pulse: the step starts reading in the next cycle
    @(negedge clk);
    old_pos       = pos;
    rdy_valid     = 1'b1;
    rdy.half      = next_half;
    rdy.tag.cal   = cal_of(frame);
    rdy.tag.start = 1'b0;
    rdy.tag.frame = frame;
    rdy.tag.step  = StepW'(step);
    @(negedge clk);
    rdy_valid = 1'b0;
    next_half = !next_half;
    sched_steps++;

    // Decision point cycle
    if (!sched_evt.step_start || sched_evt.swapped !== swap || sched_evt.cancelled !== cancel ||
        sched_evt.missed !== missed || !pos.valid || pos.frame !== frame ||
        pos.step !== StepW'(step)) begin
      errors++;
      $display("SCHED %s: frame %h step %0d got %p pos %p, expected swap %0d cancel %0d missed %0d",
               name, frame, step, sched_evt, pos, swap, cancel, missed);
    end
    if (old_pos.valid && (old_pos.frame === frame && old_pos.step === StepW'(step))) begin
      errors++;
      $display("SCHED %s: position moved before the step started", name);
    end
    @(negedge clk);
    if (swap) begin
      cfg.active_bank = sched.bank;
      sched.armed = 1'b0;
    end
    if (cancel) sched.armed = 1'b0;
    if (cut_at >= 0) begin
      repeat (cut_at) @(negedge clk);
      disable_for(off);
      ref_degraded = 1'b0;
      // Events of the beats in flight at the disable are counted without
      // their beats, and a step whose beat 0 had not left is dropped whole
      repeat (3) @(negedge clk);
      exp_steps.delete();
      exp_wgt_sec = got_wgt_sec;
      exp_wgt_ded = got_wgt_ded;
      exp_map_sec = got_map_sec;
      exp_map_ded = got_map_ded;
      exp_sat     = got_sat;
      repeat (StepCycles - 130 - cut_at - off - 4) @(negedge clk);
    end else begin
      repeat (StepCycles - 130) @(negedge clk);
    end
  endtask

  task automatic sched_arm(input logic bank, input logic [FrameW-1:0] frame);
    sched.armed = 1'b1;
    sched.bank  = bank;
    sched.frame = frame;
  endtask

  task automatic sched_announce(input logic valid, input logic bank,
                                input logic [CascFrameW-1:0] frame);
    announce.valid = valid;
    announce.bank  = bank;
    announce.frame = frame;
  endtask

  task automatic sched_drain();
    repeat (200) @(negedge clk);
    if (exp_steps.size() != 0) begin
      errors++;
      $display("SCHED: %0d steps never left", exp_steps.size());
      exp_steps.delete();
    end
  endtask

  task automatic sched_cases();
    int unsigned errors_at_start;
    errors_at_start = errors;

    // Both banks loaded and distinct
    sweep_tables();
    load_bank(1'b0);
    load_bank(1'b1);
    cfg.offset      = '0;
    cfg.active_bank = 1'b0;

    // Head: announcement on steps 252 to 255 of F - 1, swap at step 0 of F
    cfg.position = 3'd0;
    sched_arm(1'b1, 32'h0000_0101);
    sched_announce(1'b1, 1'b0, 16'h0100);
    for (int s = 251; s < 256; s++) sched_step(32'h0000_0100, s, "head announces");
    sched_step(32'h0000_0101, 0, "head swaps");
    sched_step(32'h0000_0101, 1, "head after swap");
    sched_announce(1'b0, 1'b0, '0);

    // Head: 32-bit frame compare across the 16-bit tag wrap
    sched_arm(1'b0, 32'h0002_0000);
    sched_step(32'h0000_FFFF, 254, "wrap, other epoch");
    sched_step(32'h0000_FFFF, 255, "wrap, other epoch");
    sched_step(32'h0001_0000, 0, "wrap, early frame");
    sched_step(32'h0001_FFFF, 253, "wrap, announcing");
    sched_step(32'h0001_FFFF, 255, "wrap, announcing");
    sched_step(32'h0002_0000, 0, "wrap, head swaps");

    // Head: an announcement is never its own decision
    sched_announce(1'b1, 1'b1, 16'h02FF);
    sched_step(32'h0000_0300, 0, "head ignores announcement");
    sched_drain();

    // Other tile: armed with the announcement of B for G
    cfg.position = 3'd2;
    sched_arm(1'b1, 32'h0001_0000);
    sched_announce(1'b1, 1'b1, 16'hFFFF);
    sched_step(32'h0000_FFFF, 255, "mid before swap");
    sched_step(32'h0001_0000, 0, "mid swaps across the wrap");
    sched_step(32'h0001_0000, 1, "mid after swap");

    // Armed, no announcement for G: a stale one does not count
    sched_arm(1'b0, 32'h0000_0400);
    sched_announce(1'b1, 1'b0, 16'h03FE);
    sched_step(32'h0000_0400, 0, "mid without announcement");

    // Armed, announcement of the other bank: cancelled, missed, degraded
    sched_arm(1'b0, 32'h0000_0500);
    sched_announce(1'b1, 1'b1, 16'h04FF);
    sched_step(32'h0000_04FF, 255, "before the split");
    sched_step(32'h0000_0500, 0, "announcement disagrees");
    sched_step(32'h0000_0500, 1, "degraded");
    sched_announce(1'b0, 1'b0, '0);
    sched_step(32'h0000_0501, 0, "degraded, no announcement");

    // Agreement again clears the degraded flag at the decision point
    sched_announce(1'b1, 1'b1, 16'h05FF);
    sched_step(32'h0000_05FF, 255, "degraded before agreement");
    sched_step(32'h0000_0600, 0, "agreement");
    sched_step(32'h0000_0600, 1, "after agreement");

    // Not armed, announcement of a bank other than the active one
    sched_announce(1'b1, 1'b0, 16'h06FF);
    sched_step(32'h0000_0700, 0, "missed while not armed");
    sched_step(32'h0000_0700, 1, "degraded");

    // Disable clears the degraded state and the position
    repeat (150) @(negedge clk);
    enable = 1'b0;
    ref_degraded = 1'b0;
    repeat (20) @(negedge clk);
    if (pos.valid) begin
      errors++;
      $display("SCHED: position valid while disabled");
    end
    enable = 1'b1;
    sched_announce(1'b0, 1'b0, '0);
    sched_step(32'h0000_0701, 3, "after disable");

    // Armed for a frame already past: cancelled at the next decision point
    sched_arm(1'b0, 32'h0000_0800);
    sched_step(32'h0000_0900, 1, "past frame, no decision point");
    sched_step(32'h0000_0900, 0, "past frame");
    cfg.position = 3'd0;
    sched_arm(1'b0, 32'h0000_0950);
    sched_step(32'h0000_0A00, 0, "head, past frame");

    // Armed for a later frame: no change, then swaps at its own frame
    cfg.position = 3'd1;
    sched_arm(1'b0, 32'h0000_0B10);
    sched_announce(1'b1, 1'b0, 16'h0AFF);
    sched_step(32'h0000_0B00, 0, "future frame");
    sched_announce(1'b1, 1'b0, 16'h0B0F);
    sched_step(32'h0000_0B10, 0, "future frame reached");

    // Not armed, announcement of the active bank: no change
    sched_announce(1'b1, 1'b0, 16'h0BFF);
    sched_step(32'h0000_0C00, 0, "announcement agrees");
    sched_drain();

    // Disables of 1, 2, 3 and 7 cycles in mid-step and one with beat 0 in the
    // dot product, each followed by a step that starts at beat 0
    sched_announce(1'b0, 1'b0, '0);
    sched_step(32'h0000_0D00, 10, "cut for 1 cycle", 300, 1);
    sched_step(32'h0000_0D00, 11, "after the 1-cycle cut");
    sched_step(32'h0000_0D00, 12, "cut for 2 cycles", 301, 2);
    sched_step(32'h0000_0D00, 13, "after the 2-cycle cut");
    sched_step(32'h0000_0D00, 14, "cut for 3 cycles", 302, 3);
    sched_step(32'h0000_0D00, 15, "after the 3-cycle cut");
    sched_step(32'h0000_0D00, 16, "cut for 7 cycles", 303, 7);
    sched_step(32'h0000_0D00, 17, "after the 7-cycle cut");
    sched_step(32'h0000_0D00, 18, "cut on beat 0", 4, 1);
    sched_step(32'h0000_0D00, 19, "after the cut on beat 0");
    sched_drain();

    if (stray_outcomes != 0) begin
      errors++;
      $display("SCHED: %0d outcome pulses away from a step start", stray_outcomes);
    end
    $display("bfm: scheduler, %0d steps : %s", sched_steps,
             (errors == errors_at_start) ? "ok" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    make_columns();
    cfg       = '0;
    rdy_valid = 1'b0;
    rdy       = '0;
    tbl       = '0;
    sched     = '0;
    announce  = '0;
    for (int h = 0; h < 2; h++)
    for (int e = 0; e < NumElem; e++)
    for (int k = 0; k < Bins; k++) begin
      xmem[h][e][k].i = AnaW'($urandom);
      xmem[h][e][k].q = AnaW'($urandom);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Sweep both banks, then load bank 1
    sweep_tables();
    load_bank(1'b1);

    // Two steps on bank 1 from halves 0 and 1, offset 0
    enable          = 1'b1;
    cfg.offset      = '0;
    cfg.active_bank = 1'b1;
    step_bank       = 1'b1;
    for (int s = 0; s < 2; s++) begin
      repeat (20) @(negedge clk);
      if (s == 1) cfg.offset = OffsetW'(MaxOffset);
      exp_steps.push_back('{cal: 1'(s), frame: 16'h1234, step: StepW'(7 + s), half: 1'(s),
                            bank: step_bank, swap: 1'b0, swap_bank: 1'b0, degraded: 1'b0});
      rdy_valid     = 1'b1;
      rdy.half      = 1'(s);
      rdy.tag.cal   = 1'(s);
      rdy.tag.start = 1'b0;
      rdy.tag.frame = 32'h0005_1234;
      rdy.tag.step  = StepW'(7 + s);
      rdy_cycles[s] = cycle;
      @(negedge clk);
      rdy_valid = 1'b0;
      // Standby bank writes while the step reads bank 1
      if (s == 1) begin
        for (int n = 0; n < 200; n++) begin
          write_table(TblWgt, 1'b0, $urandom_range(NumSlots - 1, 0), $urandom_range(NumElem - 1, 0),
                      TblDataW'($urandom));
        end
        for (int n = 0; n < 100; n++) begin
          write_table(TblMap, 1'b0, $urandom_range(NumSlots - 1, 0), 0, TblDataW'($urandom));
        end
        repeat (StepCycles - 21 - 600) @(negedge clk);
      end else begin
        repeat (StepCycles - 21) @(negedge clk);
      end
    end
    repeat (MaxOffset) @(negedge clk);
    repeat (50) @(negedge clk);

    if (beats_seen != 2 * NumBeats) begin
      errors++;
      $display("BEATS %0d", beats_seen);
    end
    if (got_wgt_sec != exp_wgt_sec || got_wgt_ded != exp_wgt_ded || got_map_sec != exp_map_sec ||
        got_map_ded != exp_map_ded || got_sat != exp_sat || got_logs == 0) begin
      errors++;
      $display("COUNTS wsec %0d/%0d wded %0d/%0d msec %0d/%0d mded %0d/%0d sat %0d/%0d logs %0d",
               got_wgt_sec, exp_wgt_sec, got_wgt_ded, exp_wgt_ded, got_map_sec, exp_map_sec,
               got_map_ded, exp_map_ded, got_sat, exp_sat, got_logs);
    end
    if (first_beat_cycles[1] - rdy_cycles[1] != first_beat_cycles[0] - rdy_cycles[0] + MaxOffset)
    begin
      errors++;
      $display("OFFSET: first beat %0d cycles after the pulse",
               first_beat_cycles[1] - rdy_cycles[1]);
    end
    sched_cases();
    if (got_wgt_sec != exp_wgt_sec || got_wgt_ded != exp_wgt_ded || got_map_sec != exp_map_sec ||
        got_map_ded != exp_map_ded || got_sat != exp_sat) begin
      errors++;
      $display("SCHED COUNTS wsec %0d/%0d wded %0d/%0d msec %0d/%0d mded %0d/%0d sat %0d/%0d",
               got_wgt_sec, exp_wgt_sec, got_wgt_ded, exp_wgt_ded, got_map_sec, exp_map_sec,
               got_map_ded, exp_map_ded, got_sat, exp_sat);
    end
    $display("bfm: first beat %0d cycles after the ready pulse (offset 0)",
             first_beat_cycles[0] - rdy_cycles[0]);
    $display("bfm: %0d beats, wsec %0d wded %0d msec %0d mded %0d sat %0d, %0d errors", beats_seen,
             got_wgt_sec, got_wgt_ded, got_map_sec, got_map_ded, got_sat, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
