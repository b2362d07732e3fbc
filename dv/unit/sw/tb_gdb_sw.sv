// -----------------------------------------------------------------------------
// tb_gdb_sw.sv : smoke testbench of the channel switch
// -----------------------------------------------------------------------------

module tb_gdb_sw;

  import gdb_pkg::*;

  localparam int unsigned Bins = FeedK;
  localparam int unsigned Slots = NumTraffic;
  localparam int unsigned PairCycles = FeedK / 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  gdb_cfg_t cfg;
  logic beat_valid;
  gdb_beat_t beat;
  gdb_tbl_wr_t tbl;
  logic out_valid;
  gdb_pair_t out;
  gdb_sw_evt_t evt;

  initial clk = 1'b0;
  always #1 clk = !clk;

  gdb_sw dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .tbl_i       (tbl),
      .out_valid_o (out_valid),
      .out_o       (out),
      .evt_o       (evt)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written from the fixed-point specification
  // ---------------------------------------------------------------------------
  `include "gdb_tb_arith.svh"

  function automatic int bitrev(int value, int bits);
    int r;
    r = 0;
    for (int b = 0; b < bits; b++) if (value[b]) r |= 1 << (bits - 1 - b);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot assignment of each bank
  // ---------------------------------------------------------------------------
  bit slot_valid[2][Slots];
  int slot_bin[2][Slots];
  int slot_gain[2][Slots];
  int bin_owner[2][Bins];

  // A dead slot writes nothing, as after a map word with a double-bit error.
  // An intruder slot writes a bin that the table gives to the other lane.
  bit dead[Slots];
  int intrude_bin[Slots];

  task automatic assign_bank(int bank, int seed_pct);
    int perm[Bins];
    for (int b = 0; b < Bins; b++) perm[b] = b;
    for (int b = Bins - 1; b > 0; b--) begin
      int k;
      int t;
      k = $urandom_range(b, 0);
      t = perm[b];
      perm[b] = perm[k];
      perm[k] = t;
    end
    for (int b = 0; b < Bins; b++) bin_owner[bank][b] = -1;
    for (int s = 0; s < Slots; s++) begin
      int pick;
      slot_valid[bank][s] = ($urandom_range(99, 0) < seed_pct);
      slot_bin[bank][s] = perm[s];
      pick = $urandom_range(9, 0);
      if (pick == 0) slot_gain[bank][s] = -32768;
      else if (pick == 1) slot_gain[bank][s] = 32767;
      else slot_gain[bank][s] = $urandom_range(65535, 0) - 32768;
      if (slot_valid[bank][s]) bin_owner[bank][perm[s]] = s;
    end
    // Edge bins always owned
    for (int e = 0; e < 2; e++) begin
      int bin;
      int s;
      bin = (e == 0) ? 0 : Bins - 1;
      if (bin_owner[bank][bin] < 0) begin
        for (s = 0; s < Slots; s++) if (slot_bin[bank][s] == bin) break;
        slot_valid[bank][s]  = 1'b1;
        bin_owner[bank][bin] = s;
      end
    end
  endtask

  task automatic write_table(int bank);
    for (int b = 0; b < Bins; b++) begin
      @(negedge clk);
      tbl = '0;
      tbl.valid = 1'b1;
      tbl.target = TblBin;
      tbl.bank = bank[0];
      tbl.addr = TblAddrW'(b);
      tbl.data[0] = (bin_owner[bank][b] >= 0);
      tbl.data[1] = (bin_owner[bank][b] >= 0) ? bin_owner[bank][b][0] : 1'($urandom);
    end
    @(negedge clk);
    tbl = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Expected steps
  // ---------------------------------------------------------------------------
  typedef struct {
    bit cal;
    bit start;
    int frame;
    int step;
    int bank;
    longint beat_cycle;
    int vi[Bins];
    int vq[Bins];
    bit known[Bins];
    bit silent[Bins];
  } exp_step_t;

  exp_step_t exp_q[$];
  longint cycle;
  int errors;
  int exp_sat;
  int got_sat;
  int dropped_sat;
  int checked_bins;
  int steps_seen;
  int latency;
  int silent_checked;
  exp_step_t last_exp;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Beat driver
  // ---------------------------------------------------------------------------
  // keep[i] = 0 drops beat i. gap_pct spreads idle cycles inside the step.
  task automatic drive_step(int frame, int step, int bank, bit start, ref bit keep[NumBeats],
                            input int gap_pct, input bit expect_out, input int span = StepCycles,
                            input bit timed = 1'b1, input bit enable_first = 1'b0);
    exp_step_t e;
    int used;
    int value_pct;
    bit pushed;
    pushed = 1'b0;
    // The set bit flips between neighbouring steps, faster than any adoption,
    // so a tag taken from the wrong step is caught
    e.cal = 1'(frame ^ step);
    e.start = start;
    e.frame = frame & 16'hffff;
    e.step = step;
    e.bank = bank;
    e.beat_cycle = -1;
    // A bin reads zero unless its owner wrote it in this step
    for (int b = 0; b < Bins; b++) begin
      e.known[b] = 1'b1;
      e.silent[b] = (bin_owner[bank][b] >= 0);
      e.vi[b] = 0;
      e.vq[b] = 0;
    end
    used = 0;
    value_pct = $urandom_range(99, 0);
    for (int i = 0; i < NumBeats; i++) begin
      if (!keep[i]) continue;
      while ((used < span - (NumBeats - i)) && ($urandom_range(
          99, 0
      ) < gap_pct)) begin
        @(negedge clk);
        beat_valid = 1'b0;
        beat = gdb_beat_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        used++;
      end
      @(negedge clk);
      used++;
      if (enable_first) cfg.enable = 1'b1;
      beat_valid = 1'b1;
      beat = '0;
      beat.start = start;
      beat.tag.cal = e.cal;
      beat.tag.frame = CascFrameW'(frame);
      beat.tag.step = StepW'(step);
      beat.tag.beat = BeatW'(i);
      beat.tag.bank = bank[0];
      for (int q = 0; q < NumPipes; q++) begin
        int slot;
        int ci;
        int cq;
        int lim;
        slot = NumPipes * i + q;
        lim  = (value_pct < 50) ? (1 << 23) - 1 : (1 << 17);
        ci   = $urandom_range(2 * lim, 0) - lim;
        cq   = $urandom_range(2 * lim, 0) - lim;
        if ($urandom_range(19, 0) == 0) ci = (1 << 23) - 1;
        if ($urandom_range(19, 0) == 0) cq = -((1 << 23) - 1);
        beat.data[q].i = CascW'(ci);
        beat.data[q].q = CascW'(cq);
        if (slot < Slots) begin
          beat.map[q].valid = slot_valid[bank][slot] && !dead[slot];
          beat.map[q].bin = BinW'(slot_bin[bank][slot]);
          beat.map[q].gain = GainW'(slot_gain[bank][slot]);
          beat.map[q].user_sub = SubW'($urandom);
          if (intrude_bin[slot] >= 0 && !slot_valid[bank][slot]) begin
            // Gain 1 keeps the intruder's own write clear of saturation
            beat.map[q].valid = 1'b1;
            beat.map[q].bin   = BinW'(intrude_bin[slot]);
            beat.map[q].gain  = GainW'(1);
          end
          if (slot_valid[bank][slot] && !dead[slot]) begin
            int b;
            longint vi;
            longint vq;
            int clips;
            b = slot_bin[bank][slot];
            clips = 0;
            vi = sat(rnd(longint'(ci) * slot_gain[bank][slot], SwShift), AnaW, clips);
            vq = sat(rnd(longint'(cq) * slot_gain[bank][slot], SwShift), AnaW, clips);
            if (cfg.enable && cfg.role == RoleTail) exp_sat += clips;
            if (((b * step) % 2) == 1) begin
              vi = -vi;
              vq = -vq;
            end
            e.vi[b] = int'(vi);
            e.vq[b] = int'(vq);
            e.silent[b] = 1'b0;
          end
        end else begin
          // Monitor slots carry arbitrary bins and gains, which must be ignored
          beat.map[q] = gdb_map_t'({$urandom, $urandom});
        end
      end
      if ((i == NumTrafficBeats - 1) && timed) e.beat_cycle = cycle;
      if ((i >= NumTrafficBeats - 1) && expect_out && !pushed) begin
        exp_q.push_back(e);
        last_exp = e;
        pushed   = 1'b1;
      end
    end
    @(negedge clk);
    beat_valid = 1'b0;
    used++;
    if (expect_out && !pushed) begin
      exp_q.push_back(e);
      last_exp = e;
    end
    while (used < span) begin
      @(negedge clk);
      used++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output checker
  // ---------------------------------------------------------------------------
  exp_step_t cur;
  bit cur_active;
  int next_index;

  bit flush_req;
  bit enable_q;

  always @(posedge clk) begin
    got_sat  <= got_sat + int'(evt.sat);
    enable_q <= cfg.enable;
    if (out_valid && !cfg.enable && !enable_q) begin
      $display("ERROR: output while disabled");
      errors++;
    end
    if (rst_n && out_valid && enable_q) begin
      if (!cur_active) begin
        if (exp_q.size() == 0) begin
          $display("ERROR: unexpected output step, index %0d", out.index);
          errors++;
        end else begin
          cur = exp_q.pop_front();
          cur_active = 1'b1;
          next_index = 0;
          steps_seen++;
          if (cur.beat_cycle >= 0) begin
            if (latency < 0) latency = int'(cycle - cur.beat_cycle);
            else if (latency != int'(cycle - cur.beat_cycle)) begin
              $display("ERROR: latency %0d differs from %0d", cycle - cur.beat_cycle, latency);
              errors++;
            end
          end
        end
      end
      if (cur_active) begin
        if (out.index != 10'(next_index)) begin
          $display("ERROR: index %0d, expected %0d", out.index, next_index);
          errors++;
        end
        if (out.tag.start != cur.start || out.tag.frame != FrameW'(cur.frame) ||
            out.tag.step != StepW'(cur.step) || out.tag.cal != cur.cal) begin
          $display("ERROR: tag %p, expected start %0d frame %0d step %0d cal %0d", out.tag,
                   cur.start, cur.frame, cur.step, cur.cal);
          errors++;
        end
        for (int p = 0; p < 2; p++) begin
          int b;
          b = bitrev(next_index, 10) + p * PairCycles;
          if (cur.known[b]) begin
            checked_bins++;
            if (cur.silent[b]) silent_checked++;
            if (int'(out.data[p].i) != cur.vi[b] || int'(out.data[p].q) != cur.vq[b]) begin
              if (errors < 20) begin
                $display("ERROR: step %0d bin %0d: got (%0d, %0d), expected (%0d, %0d)", cur.step,
                         b, out.data[p].i, out.data[p].q, cur.vi[b], cur.vq[b]);
              end
              errors++;
            end
          end
        end
        next_index++;
        if (next_index == PairCycles) cur_active = 1'b0;
      end
    end else if (cur_active && rst_n) begin
      $display("ERROR: output gap at index %0d", next_index);
      errors++;
      cur_active = 1'b0;
    end
    if (flush_req) begin
      if (cur_active) $display("flushed step %0d at index %0d", cur.step, next_index);
      cur_active = 1'b0;
      exp_q.delete();
      flush_req = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain stage writes after a disable
  // ---------------------------------------------------------------------------
  int flight_cycles;
  int flight_writes;

  always @(posedge clk) begin
    if (flight_cycles > 0) begin
      for (int l = 0; l < NumPipes; l++) if (dut.lane_wr[l].valid) flight_writes++;
      flight_cycles--;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  bit keep[NumBeats];

  task automatic keep_all();
    for (int i = 0; i < NumBeats; i++) keep[i] = 1'b1;
  endtask

  task automatic wait_drain();
    repeat (PairCycles + 64) @(negedge clk);
  endtask

  // Valid slots of bank 0, one for each lane and bin half
  int quiet[4];

  task automatic pick_quiet();
    for (int k = 0; k < 4; k++) begin
      quiet[k] = -1;
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid[0][s] && (s % 2 == k % 2) && (slot_bin[0][s] / PairCycles == k / 2) &&
            (slot_bin[0][s] != 0) && (slot_bin[0][s] != Bins - 1)) begin
          quiet[k] = s;
          break;
        end
      end
      if (quiet[k] < 0) $fatal(1, "no slot for lane %0d and bin half %0d", k % 2, k / 2);
    end
  endtask

  // Bins of the quiet slots that carried a sample in the last expected step
  function automatic int quiet_samples();
    int n;
    n = 0;
    for (int k = 0; k < 4; k++) begin
      int b;
      b = slot_bin[0][quiet[k]];
      if (last_exp.vi[b] != 0 || last_exp.vq[b] != 0) n++;
    end
    return n;
  endfunction

  initial begin
    int frame;
    errors = 0;
    exp_sat = 0;
    got_sat = 0;
    dropped_sat = 0;
    checked_bins = 0;
    steps_seen = 0;
    silent_checked = 0;
    for (int s = 0; s < Slots; s++) begin
      dead[s] = 1'b0;
      intrude_bin[s] = -1;
    end
    latency = -1;
    flight_cycles = 0;
    flight_writes = 0;
    cycle = 0;
    cur_active = 1'b0;
    flush_req = 1'b0;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    tbl = '0;
    cfg = '0;
    cfg.role = RoleTail;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    got_sat = 0;

    assign_bank(0, 85);
    assign_bank(1, 60);
    write_table(0);
    write_table(1);
    cfg.enable = 1'b1;

    // Two idle steps with no step open must give no output
    $display("case: idle after enable");
    repeat (2 * StepCycles + 64) @(negedge clk);

    // Full steps across a frame boundary, both banks, both parities. The
    // first step after the reset has silent slots over random buffer content.
    $display("case: full steps");
    frame = 32'h0001_fffe;
    keep_all();
    pick_quiet();
    for (int k = 0; k < 4; k++) dead[quiet[k]] = 1'b1;
    drive_step(frame, 254, 0, 1'b1, keep, 0, 1'b1);
    for (int k = 0; k < 4; k++) dead[quiet[k]] = 1'b0;
    drive_step(frame, 255, 0, 1'b1, keep, 8, 1'b1);
    frame++;
    for (int s = 0; s < 4; s++) drive_step(frame, s, s / 2, 1'b0, keep, 10, 1'b1);

    // Two idle steps after a step closed by its last beat
    $display("case: idle after a closed step");
    wait_drain();
    repeat (2 * StepCycles + 64) @(negedge clk);

    // Back-to-back steps with no idle cycles
    $display("case: back-to-back steps");
    for (int s = 4; s < 7; s++) drive_step(frame, s, s % 2, 1'b0, keep, 0, 1'b1, NumBeats + 1);

    // Missing traffic beats inside a step
    $display("case: beats 300 to 700 missing");
    keep_all();
    for (int i = 300; i <= 700; i++) keep[i] = 1'b0;
    drive_step(frame, 7, 0, 1'b0, keep, 5, 1'b1, StepCycles, 1'b0);

    // Beats 1,000 to the end missing, closed by the next step
    $display("case: tail of a step missing");
    keep_all();
    for (int i = 1000; i < NumBeats; i++) keep[i] = 1'b0;
    drive_step(frame, 8, 1, 1'b0, keep, 5, 1'b1);
    keep_all();
    drive_step(frame, 9, 1, 1'b0, keep, 5, 1'b1);

    // Beat 1,023 missing, closed by a monitor beat
    $display("case: beat 1023 missing");
    keep_all();
    for (int i = 1020; i <= 1030; i++) keep[i] = 1'b0;
    drive_step(frame, 10, 0, 1'b0, keep, 5, 1'b1);

    // Skipped step, two steps of one parity in a row
    $display("case: skipped step");
    keep_all();
    drive_step(frame, 12, 0, 1'b0, keep, 5, 1'b1);
    drive_step(frame, 14, 1, 1'b0, keep, 5, 1'b1);

    // Slots that stop writing: their bins read zero from the next step on,
    // across both halves twice and a bank change, then carry samples again
    $display("case: slots stop writing");
    drive_step(frame + 7, 100, 0, 1'b0, keep, 5, 1'b1);
    if (quiet_samples() < 3) begin
      $display("ERROR: only %0d quiet bins carried a sample before the stop", quiet_samples());
      errors++;
    end
    begin
      int silent_before;
      int intruder;
      silent_before = silent_checked;
      // An unused slot of the other lane writes the bin of quiet slot 0
      intruder = -1;
      for (int s = 0; s < Slots; s++) begin
        if (!slot_valid[0][s] && (s % 2 != quiet[0] % 2)) begin
          intruder = s;
          break;
        end
      end
      if (intruder < 0) $fatal(1, "no unused slot in the other lane");
      intrude_bin[intruder] = slot_bin[0][quiet[0]];
      for (int k = 0; k < 4; k++) dead[quiet[k]] = 1'b1;
      for (int i = 0; i < 5; i++) begin
        drive_step(frame + 7, 101 + i, (i == 2) ? 1 : 0, 1'b0, keep, 5, 1'b1);
      end
      for (int k = 0; k < 4; k++) dead[quiet[k]] = 1'b0;
      intrude_bin[intruder] = -1;
      drive_step(frame + 7, 106, 0, 1'b0, keep, 5, 1'b1);
      drive_step(frame + 7, 107, 0, 1'b0, keep, 5, 1'b1);
      wait_drain();
      if (silent_checked - silent_before < 16) begin
        $display("ERROR: only %0d bins of quiet slots checked", silent_checked - silent_before);
        errors++;
      end
    end

    // Rewrite the standby bank while bank 0 runs
    $display("case: standby bank rewrite");
    drive_step(frame, 15, 0, 1'b0, keep, 5, 1'b1);
    fork
      begin
        assign_bank(1, 95);
        write_table(1);
      end
      begin
        drive_step(frame, 16, 0, 1'b0, keep, 5, 1'b1);
        drive_step(frame, 17, 0, 1'b0, keep, 5, 1'b1);
        drive_step(frame, 18, 0, 1'b0, keep, 5, 1'b1);
      end
    join
    drive_step(frame, 19, 1, 1'b0, keep, 5, 1'b1);
    drive_step(frame, 20, 1, 1'b0, keep, 5, 1'b1);

    // Disable in the middle of a step, then a new acquisition
    $display("case: disable during output and mid-step");
    drive_step(frame, 21, 1, 1'b0, keep, 5, 1'b1);
    for (int i = 600; i < NumBeats; i++) keep[i] = 1'b0;
    drive_step(frame, 22, 1, 1'b0, keep, 0, 1'b0, 700);
    cfg.enable = 1'b0;
    flush_req  = 1'b1;
    repeat (20) @(negedge clk);
    cfg.enable = 1'b1;
    keep_all();
    frame = 32'h0000_1234;
    drive_step(frame, 0, 0, 1'b1, keep, 5, 1'b1);
    drive_step(frame, 1, 0, 1'b1, keep, 5, 1'b1);

    // Head role ignores beats
    $display("case: head role");
    wait_drain();
    cfg.role = RoleHead;
    drive_step(frame, 2, 0, 1'b0, keep, 5, 1'b0);
    cfg.role = RoleTail;

    // Step whose remaining beats never arrive
    $display("case: stream stops mid-step");
    keep_all();
    for (int i = 501; i < NumBeats; i++) keep[i] = 1'b0;
    drive_step(frame, 3, 1, 1'b0, keep, 5, 1'b1, 600);
    repeat (StepCycles + PairCycles + 64) @(negedge clk);

    // Its late beats are dropped, and the next step runs normally
    $display("case: late beats after the idle close");
    for (int i = 0; i < NumBeats; i++) keep[i] = (i > 500);
    begin
      int saved_sat;
      saved_sat = exp_sat;
      drive_step(frame, 3, 1, 1'b0, keep, 5, 1'b0);
      exp_sat = saved_sat;
    end
    keep_all();
    drive_step(frame, 4, 1, 1'b0, keep, 5, 1'b1);
    drive_step(frame, 5, 0, 1'b0, keep, 5, 1'b1);

    // Disable with samples in the gain stage, after the last beat of a step,
    // for off cycles, 0 for an enable with the first beat. A step of one beat
    // is a new step at the disable, whose samples go to the other half.
    // The two steps after the enable lack the beats that were in flight, so
    // a stale sample in their bins is caught.
    $display("case: disable with samples in the gain stage");
    begin
      automatic int froms[8] = '{0, 0, 0, 0, 700, 700, 700, 700};
      automatic int last = NumTrafficBeats - 1;
      automatic int cuts[8] = '{500, 500, last, last, 700, 700, 700, 700};
      automatic int offs[8] = '{20, 1, 20, 3, 20, 2, 0, 1};
      for (int k = 0; k < 8; k++) begin
        int errors_before;
        int saved_sat;
        int silent_before;
        int owned;
        int first;
        string note;
        errors_before = errors;
        silent_before = silent_checked;
        frame = 32'h0000_2000 + k;
        first = (cuts[k] - froms[k] > 3) ? cuts[k] - 3 : froms[k];
        owned = 0;
        for (int i = first; i <= cuts[k]; i++) begin
          for (int q = 0; q < NumPipes; q++) owned += int'(slot_valid[0][NumPipes*i+q]);
        end
        wait_drain();

        // Dropped step. Its saturations may be counted in part (datasheet
        // section 2.2), so they widen the bound of the final count.
        saved_sat = exp_sat;
        for (int i = 0; i < NumBeats; i++) keep[i] = (i >= froms[k] && i <= cuts[k]);
        drive_step(frame, 0, 0, 1'b0, keep, 0, 1'b0, cuts[k] - froms[k] + 2);
        dropped_sat += exp_sat - saved_sat;
        cfg.enable = 1'b0;
        flush_req = 1'b1;
        flight_writes = 0;
        flight_cycles = 5;
        repeat (offs[k]) @(negedge clk);
        if (offs[k] > 0) cfg.enable = 1'b1;

        // Two steps without the beats of the gain stage
        for (int i = 0; i < NumBeats; i++) keep[i] = !(i >= first && i <= cuts[k]);
        drive_step(frame, 1, 0, 1'b0, keep, 0, 1'b1, StepCycles, 1'b1, offs[k] == 0);
        drive_step(frame, 2, 0, 1'b0, keep, 5, 1'b1);
        wait_drain();

        if (froms[k] != cuts[k] && flight_writes == 0) begin
          $display("ERROR: no gain stage write after the disable at beat %0d", cuts[k]);
          errors++;
        end
        if (froms[k] == cuts[k] && flight_writes != 0) begin
          $display("ERROR: %0d writes of the beat held at the disable", flight_writes);
          errors++;
        end
        if (exp_q.size() != 0 || cur_active) begin
          $display("ERROR: %0d steps missing after the enable", exp_q.size() + int'(cur_active));
          errors++;
          exp_q.delete();
          cur_active = 1'b0;
        end
        if (owned == 0 || silent_checked - silent_before != 2 * owned) begin
          $display("ERROR: %0d unwritten bins checked, %0d expected",
                   silent_checked - silent_before, 2 * owned);
          errors++;
        end
        note = (offs[k] == 0) ? ", beat at the enable" : "";
        $display("disable after beat %0d for %0d cycles%s: %0d gain stage writes, %0d errors",
                 cuts[k], (offs[k] == 0) ? 1 : offs[k], note, flight_writes,
                 errors - errors_before);
      end
    end
    keep_all();

    wait_drain();
    if (exp_q.size() != 0 || cur_active) begin
      $display("ERROR: %0d expected steps never appeared", exp_q.size() + int'(cur_active));
      errors++;
    end
    if (got_sat > exp_sat || got_sat < exp_sat - dropped_sat) begin
      $display("ERROR: saturation count %0d, expected %0d to %0d", got_sat, exp_sat - dropped_sat,
               exp_sat);
      errors++;
    end
    if (checked_bins < 20 * Bins) begin
      $display("ERROR: only %0d bins checked", checked_bins);
      errors++;
    end
    $display(
        "steps %0d, bins checked %0d, of them unwritten %0d, saturations %0d, latency %0d cycles",
        steps_seen, checked_bins, silent_checked, got_sat, latency);
    if (latency < 0) begin
      $display("ERROR: latency never measured");
      errors++;
    end
    if (errors == 0) $display("PASS tb_gdb_sw");
    else $display("FAIL tb_gdb_sw: %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("ERROR: timeout");
    $fatal(1, "FAIL tb_gdb_sw: timeout");
  end

endmodule
