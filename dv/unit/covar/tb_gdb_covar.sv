// -----------------------------------------------------------------------------
// tb_gdb_covar.sv : covariance unit testbench against the C model
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_covar;
  import gdb_pkg::*;

  localparam int unsigned BlockBytes = 2192;
  localparam int PartMax = (1 << (CascW - 1)) - 1;
  localparam int PartMin = -(1 << (CascW - 1));
  localparam int unsigned SoakRounds = 16;
  localparam realtime ClockPeriod = 3.125ns;

  // Cycles from the first to the last beat of a short step plus the idle
  // cycles after it. The reduced configuration sends the same slot 288
  // cycles apart, and the design needs only the product run of a step (at
  // most 136 cycles) to end before the next step's first named beat, which
  // its CaptureAfterRun assertion checks.
  localparam int unsigned StepPeriod = 288;

  // From the window's end in the model to the request: one product run and
  // the pipeline
  localparam int unsigned WriteLatency = CovMaxPairs + 24;

  // ---------------------------------------------------------------------------
  // C model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle gdb_cov_new();
  import "DPI-C" function void gdb_cov_arm(
    input chandle c,
    input int     first_slot,
    input int     slots,
    input int     frames
  );
  import "DPI-C" function void gdb_cov_beat(
    input chandle          c,
    input int unsigned     tag_lo,
    input int unsigned     tag_hi,
    input longint unsigned map0,
    input longint unsigned map1,
    input int              i0,
    input int              q0,
    input int              i1,
    input int              q1
  );
  import "DPI-C" function void gdb_cov_disable(input chandle c);
  import "DPI-C" function int gdb_cov_state(input chandle c);
  import "DPI-C" function int gdb_cov_block(
    input  chandle       c,
    output byte unsigned block[BlockBytes]
  );
  import "DPI-C" function longint gdb_cov_re(
    input chandle c,
    input int     k
  );

  localparam int ModelDone = 3;

  // Map fields of the named slots in a step
  typedef enum int {
    MapClean,
    MapRandom,
    MapBadOne
  } map_mode_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic start = 1'b0;
  gdb_cov_cmd_t cmd = '0;
  logic beat_valid = 1'b0;
  gdb_beat_t beat = '0;
  gdb_cov_wr_t wr;
  logic entry_valid;
  gdb_cov_entry_t entry;
  logic entry_ready = 1'b1;
  logic wr_done = 1'b0;
  logic wr_err = 1'b0;
  gdb_cov_stat_t stat;
  logic done;

  always #(ClockPeriod / 2) clk = !clk;

  gdb_covar u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .start_i      (start),
      .cmd_i        (cmd),
      .beat_valid_i (beat_valid),
      .beat_i       (beat),
      .wr_o         (wr),
      .entry_valid_o(entry_valid),
      .entry_o      (entry),
      .entry_ready_i(entry_ready),
      .wr_done_i    (wr_done),
      .wr_err_i     (wr_err),
      .stat_o       (stat),
      .done_o       (done)
  );

  // ---------------------------------------------------------------------------
  // Stimulus controls
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;

  // Cycle watchdog, about twice the length of a passing run. It sleeps on one
  // delay rather than waking in every cycle, which took a fifth of the run.
  localparam int unsigned WatchdogCycles = 44_000_000;

  initial begin
    #(ClockPeriod * WatchdogCycles);
    $display("FAIL: tb_gdb_covar watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

  int unsigned gen_first_slot = 0;
  int unsigned gen_slots = 2;
  logic [SubW-1:0] gen_sub = '0;
  logic [CascFrameW-1:0] gen_frame = '0;
  logic [StepW-1:0] gen_step = '0;
  logic gen_bank = 1'b0;
  logic gen_cal = 1'b0;
  int unsigned gen_gap_pct = 0;
  int unsigned gen_degraded_pct = 10;
  int unsigned gen_ready_pct = 100;
  bit gen_random_maps = 1'b1;
  bit gen_whole_steps = 1'b0;
  bit gen_full_scale = 1'b0;
  bit gen_stop = 1'b0;
  int unsigned named_sent = 0;

  // Clean maps at the expected first step and at the bank flips, one bad map
  logic [CascFrameW-1:0] clean_frame = '0;
  bit flip_en = 1'b0;
  logic [CascFrameW-1:0] flip_frame[2];
  logic [StepW-1:0] flip_step[2];
  bit cal_flip_en = 1'b0;
  logic [CascFrameW-1:0] cal_flip_frame = '0;
  logic [StepW-1:0] cal_flip_step = '0;
  bit bad_en = 1'b0;
  logic [CascFrameW-1:0] bad_frame = '0;
  logic [StepW-1:0] bad_step = '0;

  int unsigned resp_delay = 4;
  bit resp_err = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic signed [CascW-1:0] full_part();
    int unsigned pick;
    pick = $urandom_range(0, 2);
    if (pick == 0) return CascW'(PartMin);
    if (pick == 1) return CascW'(PartMax);
    return CascW'(-PartMax);
  endfunction

  function automatic logic signed [CascW-1:0] random_part();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    if (pick < 3) return full_part();
    return CascW'($urandom);
  endfunction

  function automatic gdb_cplx24_t random_cplx();
    gdb_cplx24_t value;
    value.i = random_part();
    value.q = random_part();
    return value;
  endfunction

  function automatic gdb_map_t random_map();
    gdb_map_t map;
    map.valid    = 1'($urandom);
    map.user_sub = SubW'($urandom);
    map.bin      = BinW'($urandom);
    map.gain     = GainW'($urandom);
    return map;
  endfunction

  function automatic gdb_map_t clean_map();
    gdb_map_t map;
    map          = random_map();
    map.valid    = 1'b1;
    map.user_sub = gen_sub;
    return map;
  endfunction

  function automatic gdb_map_t bad_map();
    gdb_map_t map;
    map = clean_map();
    if ($urandom_range(0, 1) == 0) map.valid = 1'b0;
    else map.user_sub = gen_sub ^ SubW'($urandom_range(1, (1 << SubW) - 1));
    return map;
  endfunction

  function automatic bit gap_now();
    return $urandom_range(0, 99) < gen_gap_pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat stream, one step at a time from the generator position
  // ---------------------------------------------------------------------------
  // A short step holds beat 0 and the named beats with one beat either side
  function automatic bit beat_sent(input int unsigned b);
    int first_beat, last_beat;
    first_beat = int'(gen_first_slot / 2);
    last_beat  = int'((gen_first_slot + gen_slots - 1) / 2);
    return gen_whole_steps || b == 0 || (int'(b) >= first_beat - 1 && int'(b) <= last_beat + 1);
  endfunction

  task automatic send_step();
    map_mode_e mode;
    int unsigned bad_role;
    int role;
    int unsigned slot;
    int unsigned sent;
    gdb_beat_t next;
    gdb_cplx24_t full_value[CovMaxSlots];

    for (int f = 0; f < 2; f++) begin
      if (flip_en && gen_frame == flip_frame[f] && gen_step == flip_step[f]) gen_bank = !gen_bank;
    end
    if (cal_flip_en && gen_frame == cal_flip_frame && gen_step == cal_flip_step) gen_cal = !gen_cal;
    if (bad_en && gen_frame == bad_frame && gen_step == bad_step) mode = MapBadOne;
    else if (gen_step == 0 && gen_frame == clean_frame) mode = MapClean;
    else if (flip_en && ((gen_frame == flip_frame[0] && gen_step == flip_step[0]) ||
                         (gen_frame == flip_frame[1] && gen_step == flip_step[1])))
      mode = MapClean;
    else mode = gen_random_maps ? MapRandom : MapClean;
    bad_role = $urandom_range(0, gen_slots - 1);

    // Slots 0 and 1 at -2^23 in both parts reach the bound of every sum
    for (int unsigned r = 0; r < CovMaxSlots; r++) begin
      if (r < 2) begin
        full_value[r].i = CascW'(PartMin);
        full_value[r].q = CascW'(PartMin);
      end else begin
        full_value[r].i = full_part();
        full_value[r].q = full_part();
      end
    end

    sent = 0;
    for (int unsigned b = 0; b < NumBeats; b++) begin
      if (!beat_sent(b)) continue;
      while (gap_now()) begin
        @(negedge clk);
        beat_valid = 1'b0;
      end
      @(negedge clk);
      if (gen_stop) begin
        beat_valid = 1'b0;
        return;
      end
      next               = '0;
      next.start         = 1'($urandom);
      next.tag.frame     = gen_frame;
      next.tag.step      = gen_step;
      next.tag.beat      = BeatW'(b);
      next.tag.bank      = gen_bank;
      next.tag.swap      = 1'($urandom);
      next.tag.swap_bank = 1'($urandom);
      next.tag.degraded  = $urandom_range(0, 99) < gen_degraded_pct;
      next.tag.cal       = gen_cal;
      for (int unsigned p = 0; p < NumPipes; p++) begin
        slot = 2 * b + p;
        role = int'(slot) - int'(gen_first_slot);
        next.data[p] = gen_full_scale ? full_value[$urandom_range(2, CovMaxSlots-1)] :
            random_cplx();
        next.map[p] = random_map();
        if (role >= 0 && role < int'(gen_slots)) begin
          unique case (mode)
            MapClean:  next.map[p] = clean_map();
            MapBadOne: next.map[p] = (role == int'(bad_role)) ? bad_map() : clean_map();
            default:   next.map[p] = ($urandom_range(0, 1) == 0) ? clean_map() : bad_map();
          endcase
          if (gen_full_scale) next.data[p] = full_value[role];
        end
      end
      beat_valid = 1'b1;
      beat = next;
      sent++;
      if (2 * b + 1 >= gen_first_slot && 2 * b <= gen_first_slot + gen_slots - 1) named_sent++;
    end
    @(negedge clk);
    beat_valid = 1'b0;
    if (!gen_whole_steps && sent + 1 < StepPeriod) repeat (StepPeriod - sent - 1) @(negedge clk);
    gen_step = gen_step + 1'b1;
    if (gen_step == 0) gen_frame = gen_frame + 1'b1;
  endtask

  task automatic send_steps(input int unsigned count);
    for (int unsigned s = 0; s < count && !gen_stop; s++) send_step();
  endtask

  task automatic jump_to(input logic [CascFrameW-1:0] frame, input logic [StepW-1:0] step);
    gen_frame = frame;
    gen_step  = step;
  endtask

  // ---------------------------------------------------------------------------
  // Model feed, in the order of the rules: the beat of a cycle, then the
  // disable, then an accepted cov
  // ---------------------------------------------------------------------------
  chandle model;
  bit enable_prev = 1'b0;
  bit model_armed = 1'b0;
  int unsigned closed_at = 0;
  bit closed_seen = 1'b0;
  logic [AxiAddrW-1:0] ref_addr = '0;

  function automatic longint unsigned map_word(input gdb_map_t map);
    return longint'(map_pack(map));
  endfunction

  always @(posedge clk) begin
    longint unsigned map0, map1;
    bit model_moved;
    map0 = map_word(beat.map[0]);
    map1 = map_word(beat.map[1]);
    if (!rst_n) begin
      enable_prev = 1'b0;
      model_armed = 1'b0;
      closed_seen = 1'b0;
    end else begin
      if (beat_valid && model_armed) begin
        gdb_cov_beat(model, beat.tag[31:0], 32'(beat.tag >> 32), map0, map1, int'(beat.data[0].i),
                     int'(beat.data[0].q), int'(beat.data[1].i), int'(beat.data[1].q));
      end
      if (enable_prev && !enable && model_armed) gdb_cov_disable(model);
      model_moved = beat_valid || (enable_prev && !enable);
      if (model_armed && !closed_seen && model_moved && gdb_cov_state(model) == ModelDone) begin
        closed_seen = 1'b1;
        closed_at   = cycle;
      end
      if (start) begin
        gdb_cov_arm(model, int'(cmd.first_slot), int'(cmd.slots), int'(cmd.frames));
        model_armed = 1'b1;
        closed_seen = 1'b0;
        ref_addr    = cmd.addr;
      end
      enable_prev = enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Request, entry stream, responder and status checks
  // ---------------------------------------------------------------------------
  byte unsigned block[BlockBytes];
  int block_entries = 0;
  int unsigned entries_seen = 0;
  int unsigned nonzero_entries = 0;
  int unsigned blocks_written = 0;
  int unsigned blocks_expected = 0;
  int unsigned done_count = 0;
  int unsigned done_mark = 0;
  bit wr_prev = 1'b0;
  bit late_reported = 1'b0;
  bit resp_busy = 1'b0;
  int unsigned resp_wait = 0;
  bit done_due = 1'b0;
  gdb_status_e status_due = StPending;
  gdb_status_e last_status = StPending;
  gdb_cov_header_t last_header;

  // Intended outcome of the current case, checked against the model too
  bit want_any = 1'b0;
  gdb_status_e want_status = StOk;
  int want_bank = -1;
  int want_cal = -1;
  longint want_samples = -1;
  bit want_degraded = 1'b0;
  bit want_zero = 1'b0;

  function automatic logic [127:0] block_beat(input int unsigned index);
    logic [127:0] value;
    for (int unsigned b = 0; b < 16; b++) value[8*b+:8] = block[16*index+b];
    return value;
  endfunction

  task automatic check_request();
    int length;
    gdb_cov_header_t expected;
    blocks_written++;
    entries_seen = 0;
    nonzero_entries = 0;
    if (!model_armed || gdb_cov_state(model) != ModelDone) begin
      $display("ERROR %0d: request while the model window is open", cycle);
      errors++;
      return;
    end
    length = gdb_cov_block(model, block);
    block_entries = length / 16 - 1;
    expected = block_beat(0);
    last_header = wr.header;
    if (cycle - closed_at > WriteLatency) begin
      $display("ERROR %0d: request %0d cycles after the window closed", cycle, cycle - closed_at);
      errors++;
    end
    if (wr.addr != ref_addr || int'(wr.entries) != block_entries) begin
      $display("ERROR %0d: request address %h entries %0d, expected %h %0d", cycle, wr.addr,
               wr.entries, ref_addr, block_entries);
      errors++;
    end
    if (wr.header !== expected) begin
      $display("ERROR %0d: header differs", cycle);
      $display("  status   %h expected %h", wr.header.status, expected.status);
      $display("  flags    %0d%0d expected %0d%0d", wr.header.cal_changed, wr.header.bank_changed,
               expected.cal_changed, expected.bank_changed);
      $display("  slots    %0d expected %0d", wr.header.slots, expected.slots);
      $display("  first    %0d expected %0d", wr.header.first_slot, expected.first_slot);
      $display("  frame    %0d expected %0d", wr.header.first_frame, expected.first_frame);
      $display("  samples  %0d expected %0d", wr.header.samples, expected.samples);
      $display("  degraded %0d expected %0d", wr.header.degraded, expected.degraded);
      errors++;
    end
    if ((!want_any && expected.status != want_status) ||
        (want_bank >= 0 && expected.bank_changed != want_bank[0]) ||
        (want_cal >= 0 && expected.cal_changed != want_cal[0]) ||
        (want_samples >= 0 && longint'(expected.samples) != want_samples) ||
        (want_degraded && expected.degraded == 0)) begin
      $display(
          "ERROR %0d: case meant status %h bank %0d cal %0d samples %0d, model has %h %0d %0d %0d",
          cycle, want_status, want_bank, want_cal, want_samples, expected.status,
          expected.bank_changed, expected.cal_changed, expected.samples);
      errors++;
    end
  endtask

  task automatic check_entry();
    gdb_cov_entry_t expected;
    if (entries_seen >= block_entries) begin
      $display("ERROR %0d: entry beat %0d past the %0d of the block", cycle, entries_seen,
               block_entries);
      errors++;
      return;
    end
    expected = block_beat(entries_seen + 1);
    if (entry !== expected) begin
      $display("ERROR %0d: entry %0d re %h im %h, expected %h %h", cycle, entries_seen, entry.re,
               entry.im, expected.re, expected.im);
      errors++;
    end
    if (entry != '0) nonzero_entries++;
    entries_seen++;
  endtask

  always @(negedge clk) begin
    wr_done = 1'b0;
    wr_err = 1'b0;
    entry_ready = $urandom_range(0, 99) < gen_ready_pct;
    if (!rst_n) begin
      resp_busy = 1'b0;
      wr_prev   = 1'b0;
      done_due  = 1'b0;
    end else begin
      if (done != done_due) begin
        $display("ERROR %0d: done %0d, expected %0d", cycle, done, done_due);
        errors++;
      end
      if (done && stat.status != status_due) begin
        $display("ERROR %0d: COV_STATUS %h, expected %h", cycle, stat.status, status_due);
        errors++;
      end
      if (done) begin
        done_count++;
        last_status = stat.status;
        model_armed = 1'b0;
      end
      if (!stat.busy && stat.status != last_status) begin
        $display("ERROR %0d: COV_STATUS %h while idle, expected %h", cycle, stat.status,
                 last_status);
        errors++;
      end
      if (stat.busy != (model_armed || done_due)) begin
        if (!(done_due && !stat.busy)) begin
          $display("ERROR %0d: COV_BUSY %0d with the model %s", cycle, stat.busy,
                   model_armed ? "armed" : "idle");
          errors++;
        end
      end
      done_due = 1'b0;
      if (wr.valid && !wr_prev) check_request();

      // The ready just drawn and the shown beat move at the next edge
      if (entry_valid && entry_ready) begin
        if (!wr.valid) begin
          $display("ERROR %0d: entry beat outside a request", cycle);
          errors++;
        end else begin
          check_entry();
        end
      end
      if (!wr.valid && closed_seen && model_armed && cycle - closed_at > WriteLatency &&
          !late_reported) begin
        $display("ERROR %0d: no request after the window closed", cycle);
        late_reported = 1'b1;
        errors++;
      end
      if (wr.valid && !resp_busy && entries_seen == block_entries && !entry_valid) begin
        resp_busy = 1'b1;
        resp_wait = resp_delay;
      end
      if (resp_busy) begin
        if (resp_wait == 0) begin
          wr_done    = 1'b1;
          wr_err     = resp_err;
          resp_busy  = 1'b0;
          done_due   = 1'b1;
          status_due = resp_err ? StBusError : gdb_status_e'(block[0]);
        end else begin
          resp_wait--;
        end
      end
      wr_prev = wr.valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Case helpers
  // ---------------------------------------------------------------------------
  task automatic start_cov(input int unsigned first_slot, input int unsigned slots,
                           input int unsigned frames, input gdb_status_e status,
                           input int bank_changed, input longint samples, input bit now = 1'b0);
    gen_first_slot = first_slot;
    gen_slots = slots;
    gen_sub = SubW'($urandom);
    want_status = status;
    want_bank = bank_changed;
    want_samples = samples;
    late_reported = 1'b0;
    blocks_expected++;
    done_mark = done_count;
    if (!now) @(negedge clk);
    start = 1'b1;
    cmd.first_slot = SlotW'(first_slot);
    cmd.slots = CovSlotsW'(slots);
    cmd.frames = CovFramesW'(frames);
    cmd.addr = AxiAddrW'($urandom) & ~AxiAddrW'(15);
    @(negedge clk);
    start = 1'b0;
    cmd   = $bits(gdb_cov_cmd_t)'({$urandom, $urandom, $urandom});
  endtask

  task automatic wait_done();
    int unsigned timeout;
    timeout = 0;
    while (done_count == done_mark) begin
      @(negedge clk);
      timeout++;
      if (timeout > 4 * StepCycles * StepsPerFrame) begin
        $display("ERROR %0d: no done", cycle);
        errors++;
        return;
      end
    end
  endtask

  task automatic report(input string name);
    $display("case %-36s J %2d status %h flags %0d%0d samples %6d degraded %5d nonzero %3d  %s",
             name, last_header.slots, last_header.status, last_header.cal_changed,
             last_header.bank_changed, last_header.samples, last_header.degraded, nonzero_entries,
             errors == 0 ? "ok" : "errors");
    want_cal = -1;
    want_degraded = 1'b0;
    if (want_zero && nonzero_entries != 0) begin
      $display("ERROR: %s: %0d entries not zero", name, nonzero_entries);
      errors++;
    end
    want_zero = 1'b0;

    // Stop at the first failing case, so a mutant run ends early
    if (errors != 0) begin
      $display("FAIL tb_gdb_covar: %0d errors by case %s", errors, name);
      $fatal(1, "first failing case");
    end
  endtask

  task automatic set_flips(input bit enable_flips, input logic [CascFrameW-1:0] frame0,
                           input logic [StepW-1:0] step0, input logic [CascFrameW-1:0] frame1,
                           input logic [StepW-1:0] step1);
    flip_en = enable_flips;
    flip_frame[0] = frame0;
    flip_step[0] = step0;
    flip_frame[1] = frame1;
    flip_step[1] = step1;
  endtask

  function automatic int unsigned slot_of(input int unsigned slots, input bit odd,
                                          input int unsigned highest = NumSlots);
    int unsigned slot;
    slot = 2 * $urandom_range(0, (highest - slots) / 2);
    if (odd) slot = (slot + slots >= NumSlots) ? slot - 1 : slot + 1;
    return slot;
  endfunction

  // Polled at the clock edges, because a wait on an expression costs the
  // simulator a trigger of its own in every cycle of the run
  task automatic wait_step(input logic [CascFrameW-1:0] frame, input logic [StepW-1:0] step);
    while (!(gen_frame == frame && gen_step == step)) @(posedge clk);
  endtask

  // Returns at the falling edge that shows named beat rel (1 or more) of the
  // current step, in a step sent without gaps
  task automatic wait_named(input int unsigned rel);
    logic [BeatW-1:0] prior;
    prior = BeatW'(gen_first_slot / 2 + rel - 1);
    @(posedge clk);
    while (!(beat_valid && beat.tag.beat == prior && beat.tag.step == gen_step &&
             beat.tag.frame == gen_frame))
      @(posedge clk);
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Full-scale window of 255 frames
  // ---------------------------------------------------------------------------
  // A 255-frame window is 65,280 steps, which the full tile takes 83.6 M
  // cycles to send, far past the length of a top-level test. Here each step
  // is cut to beat 0 and the named beats with a neighbour either side, sent
  // back to back and 288 cycles apart, so the window takes 18.8 M cycles.
  task automatic full_scale_case();
    longint bound;
    longint sum;
    gen_full_scale   = 1'b1;
    gen_random_maps  = 1'b0;
    gen_degraded_pct = 0;
    jump_to(16'hfff0, 8'd255);
    clean_frame = 16'hfff1;
    start_cov(slot_of(CovMaxSlots, 1'b1), CovMaxSlots, 255, StOk, 0, 255 * StepsPerFrame);
    send_steps(1 + 255 * StepsPerFrame + 1);
    wait_done();

    // Entries of slots 0 and 1 reach 65,280 2^47 = 2^63 - 2^55
    bound = (longint'(1) << 63) - (longint'(1) << 55);
    for (int k = 0; k < 3; k++) begin
      sum = gdb_cov_re(model, k == 2 ? CovMaxSlots : k);
      if (sum != bound) begin
        $display("ERROR: full-scale entry %0d re %h, expected %h", k, sum, bound);
        errors++;
      end
    end
    report("full scale, J = 16, N = 255");
    gen_full_scale   = 1'b0;
    gen_random_maps  = 1'b1;
    gen_degraded_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Random windows, outcome from the model alone
  // ---------------------------------------------------------------------------
  task automatic soak_case(input int unsigned round);
    logic [CascFrameW-1:0] first;
    int unsigned slots;
    int unsigned frames;
    int unsigned sent;
    int unsigned disable_after;
    bit cut;

    first = CascFrameW'($urandom);
    slots = $urandom_range(CovMinSlots, CovMaxSlots);
    frames = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 255) : 1;
    sent = $urandom_range(1, StepsPerFrame - 1);
    cut = $urandom_range(0, 2) == 0;
    disable_after = $urandom_range(0, 30_000);
    gen_gap_pct = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 30);
    gen_ready_pct = $urandom_range(20, 100);
    resp_delay = $urandom_range(0, 40);
    resp_err = $urandom_range(0, 4) == 0;
    set_flips(1'($urandom_range(0, 1)), first, 8'($urandom_range(1, 255)), first, 8'($urandom_range(
              1, 255)));
    cal_flip_en = 1'($urandom_range(0, 1));
    cal_flip_frame = first;
    cal_flip_step = 8'($urandom_range(1, 255));
    clean_frame = first;
    bad_en = $urandom_range(0, 2) == 0;
    bad_frame = first;
    bad_step = flip_en && $urandom_range(0, 1) == 0 ? flip_step[0] : 8'd0;
    jump_to(first - 1'b1, 8'($urandom_range(250, 255)));

    want_any = 1'b1;
    start_cov(slot_of(slots, 1'($urandom)), slots, frames, StOk, -1, -1);
    send_steps(StepsPerFrame - gen_step);
    if (cut) begin
      fork
        send_steps(sent);
        begin
          repeat (disable_after) @(negedge clk);
          enable   = 1'b0;
          gen_stop = 1'b1;
        end
      join
      gen_stop = 1'b0;
      repeat (4) @(negedge clk);
      enable = 1'b1;
    end else if (frames > 1) begin
      send_steps(sent);
      jump_to(first + 16'(frames - 1), 8'd200);
      send_steps(StepsPerFrame - 200 + 1);
    end else begin
      send_steps(StepsPerFrame + 1);
    end
    wait_done();
    want_any = 1'b0;
    bad_en = 1'b0;
    cal_flip_en = 1'b0;
    gen_gap_pct = 0;
    gen_ready_pct = 100;
    resp_delay = 4;
    resp_err = 1'b0;
    set_flips(1'b0, '0, '0, '0, '0);
    report($sformatf("random %0d, N = %0d%s", round, frames, cut ? ", disabled" : ""));
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned written;
    int unsigned first_slot;
    int unsigned count;

    model = gdb_cov_new();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable = 1'b1;

    // J = 2 even, then J = 2 odd started in the cycle after done
    jump_to(16'd100, 8'd254);
    clean_frame = 16'd101;
    start_cov(slot_of(2, 1'b0), 2, 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(2 + 2 * StepsPerFrame + 1);
      begin
        wait_done();
        report("J = 2, even first slot");
        clean_frame = 16'd102;
        start_cov(slot_of(2, 1'b1), 2, 1, StOk, 0, StepsPerFrame);
        wait_done();
        report("J = 2, odd first slot, cycle after done");
      end
    join

    // J = 16 both parities, whole steps, the second started in the cycle of done
    gen_whole_steps = 1'b1;
    jump_to(16'd110, 8'd255);
    clean_frame = 16'd111;
    start_cov(slot_of(16, 1'b1, 800), 16, 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(1 + 2 * StepsPerFrame + 1);
      begin
        wait (done_count != done_mark);
        report("J = 16, odd first slot, whole steps");
        clean_frame = 16'd112;
        start_cov(slot_of(16, 1'b0), 16, 1, StOk, 0, StepsPerFrame, 1'b1);
        wait_done();
        report("J = 16, even first slot, cycle of done");
      end
    join
    gen_whole_steps = 1'b0;

    // Highest slots with gaps and backpressure, first slot 0 on the opening beat
    gen_gap_pct = 20;
    gen_ready_pct = 30;
    jump_to(16'd120, 8'd255);
    clean_frame = 16'd121;
    start_cov(NumSlots - 15, 15, 2, StOk, 0, 2 * StepsPerFrame);
    send_steps(1 + 2 * StepsPerFrame + 1);
    wait_done();
    report("last slot 2,303, J = 15, stalled");
    jump_to(16'd125, 8'd255);
    clean_frame = 16'd126;
    gen_bank = 1'b1;
    gen_cal = 1'b1;
    want_cal = 0;
    start_cov(0, 3, 1, StOk, 0, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    report("first slot 0, J = 3, bank 1, stalled");
    gen_gap_pct   = 0;
    gen_ready_pct = 100;

    // Bank change and back, calibration change, degraded beats
    jump_to(16'd130, 8'd255);
    clean_frame = 16'd131;
    set_flips(1'b1, 16'd131, 8'd100, 16'd132, 8'd30);
    cal_flip_en = 1'b1;
    cal_flip_frame = 16'd132;
    cal_flip_step = 8'd5;
    want_cal = 1;
    want_degraded = 1'b1;
    start_cov(slot_of(7, 1'b1), 7, 2, StOk, 1, 2 * StepsPerFrame);
    send_steps(1 + 2 * StepsPerFrame + 1);
    wait_done();
    report("bank and cal changed, degraded");
    set_flips(1'b0, '0, '0, '0, '0);
    cal_flip_en = 1'b0;

    // Bad map after a bank change
    jump_to(16'd140, 8'd255);
    clean_frame = 16'd141;
    set_flips(1'b1, 16'd141, 8'd60, 16'd141, 8'd61);
    bad_en = 1'b1;
    bad_frame = 16'd141;
    bad_step = 8'd60;
    start_cov(slot_of(9, 1'b0), 9, 1, StMapMismatch, 1, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    report("map mismatch after bank change");
    set_flips(1'b0, '0, '0, '0, '0);

    // Bad map at the first step
    jump_to(16'd150, 8'd255);
    clean_frame = 16'd151;
    bad_frame = 16'd151;
    bad_step = 8'd0;
    start_cov(slot_of(16, 1'b1), 16, 1, StMapMismatch, 0, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    report("map mismatch at first step");

    // Bad map on a step that is not checked
    gen_random_maps = 1'b0;
    jump_to(16'd160, 8'd255);
    clean_frame = 16'd161;
    bad_frame = 16'd161;
    bad_step = 8'd1;
    start_cov(slot_of(5, 1'b0), 5, 1, StOk, 0, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    report("bad map on an unchecked step");
    bad_en = 1'b0;
    gen_random_maps = 1'b1;

    // Disabled before the window opens, after a window with sums
    jump_to(16'd200, 8'd100);
    want_zero = 1'b1;
    start_cov(slot_of(16, 1'b0), 16, 1, StAborted, 0, 0);
    send_steps(50);
    enable = 1'b0;
    repeat (3) @(negedge clk);
    enable = 1'b1;
    wait_done();
    report("disabled before the window");

    // A window whose sums are left in the RAM, then one disabled in its first
    // step before the last named beat
    jump_to(16'd205, 8'd255);
    clean_frame = 16'd206;
    start_cov(slot_of(16, 1'b1), 16, 1, StOk, 0, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    report("sums left for the next window");
    jump_to(16'd208, 8'd255);
    clean_frame = 16'd209;
    want_zero   = 1'b1;
    start_cov(slot_of(16, 1'b1), 16, 1, StAborted, 0, 0);
    fork
      send_steps(2);
      begin
        wait_step(16'd209, 8'd0);
        wait_named(4);
        enable   = 1'b0;
        gen_stop = 1'b1;
      end
    join
    gen_stop = 1'b0;
    wait_done();
    enable = 1'b1;
    report("disabled in the first step");

    // Disabled inside the window on a named beat
    jump_to(16'd210, 8'd250);
    clean_frame = 16'd211;
    start_cov(slot_of(11, 1'b1), 11, 2, StAborted, 0, StepsPerFrame + 77);
    fork
      send_steps(6 + StepsPerFrame + 78);
      begin
        wait_step(16'd212, 8'd77);
        wait_named(2);
        enable   = 1'b0;
        gen_stop = 1'b1;
      end
    join
    gen_stop = 1'b0;
    wait_done();
    enable = 1'b1;
    report("disabled inside the window");

    // Disabled while the products of a step run
    for (int unsigned wait_cycles = 1; wait_cycles < 120; wait_cycles += 59) begin
      jump_to(16'd215 + 16'(wait_cycles), 8'd255);
      clean_frame = 16'd216 + 16'(wait_cycles);
      start_cov(slot_of(16, 1'b0), 16, 1, StAborted, 0, 31);
      fork
        send_steps(1 + StepsPerFrame + 1);
        begin
          wait_step(clean_frame, 8'd30);
          wait_named(7);
          repeat (wait_cycles) @(negedge clk);
          enable   = 1'b0;
          gen_stop = 1'b1;
        end
      join
      gen_stop = 1'b0;
      wait_done();
      enable = 1'b1;
      report($sformatf("disabled %0d cycles into a run", wait_cycles));
    end

    // Disabled in the cycle of the closing beat, and during its run
    for (int unsigned wait_cycles = 0; wait_cycles < 9; wait_cycles += 8) begin
      jump_to(16'd250 + 16'(wait_cycles), 8'd255);
      clean_frame = 16'd251 + 16'(wait_cycles);
      first_slot  = slot_of(6, 1'b1);
      start_cov(first_slot, 6, 1, StOk, 0, StepsPerFrame);
      fork
        send_steps(1 + StepsPerFrame + 1);
        begin
          wait_step(clean_frame, 8'd255);
          wait_named(3);
          repeat (wait_cycles) @(negedge clk);
          enable   = 1'b0;
          gen_stop = 1'b1;
        end
      join
      gen_stop = 1'b0;
      wait_done();
      enable = 1'b1;
      report(wait_cycles == 0 ? "disabled with the closing beat" : "disabled during the last run");
    end

    // Disabled while the request waits, stalled entries
    jump_to(16'd270, 8'd255);
    clean_frame = 16'd271;
    resp_delay = 300;
    gen_ready_pct = 10;
    start_cov(slot_of(12, 1'b1), 12, 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(1 + StepsPerFrame + 1);
      begin
        while (wr.valid !== 1'b1) @(negedge clk);
        repeat (20) @(negedge clk);
        enable = 1'b0;
        repeat (30) @(negedge clk);
        enable = 1'b1;
        wait_done();
      end
    join
    resp_delay = 4;
    gen_ready_pct = 100;
    report("disabled while the request waits");

    // Write error response
    jump_to(16'd280, 8'd255);
    clean_frame = 16'd281;
    resp_err = 1'b1;
    start_cov(slot_of(4, 1'b0), 4, 1, StOk, 0, StepsPerFrame);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    resp_err = 1'b0;
    if (stat.status != StBusError) begin
      $display("ERROR %0d: COV_STATUS %h after SLVERR", cycle, stat.status);
      errors++;
    end
    report("write error response");

    // Reset inside a window abandons it, and a cov is accepted in the first
    // cycle after reset
    jump_to(16'd290, 8'd255);
    clean_frame = 16'd291;
    written = blocks_written;
    start_cov(slot_of(10, 1'b1), 10, 1, StOk, 0, StepsPerFrame);
    blocks_expected--;
    fork
      send_steps(122);
      begin
        wait_step(16'd291, 8'd120);
        wait_named(2);
        rst_n = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    if (wr.valid !== 1'b0 || entry_valid !== 1'b0 || stat.busy !== 1'b0 || done !== 1'b0 ||
        stat.status != StPending) begin
      $display("ERROR %0d: reset left request %b entry %b busy %b done %b status %h", cycle,
               wr.valid, entry_valid, stat.busy, done, stat.status);
      errors++;
    end
    last_status = StPending;
    jump_to(16'd295, 8'd255);
    clean_frame = 16'd296;
    rst_n = 1'b1;
    start_cov(slot_of(8, 1'b0), 8, 1, StOk, 0, StepsPerFrame, 1'b1);
    send_steps(1 + StepsPerFrame + 1);
    wait_done();
    if (blocks_written != written + 1) begin
      $display("ERROR %0d: the cov abandoned by reset wrote a block", cycle);
      errors++;
    end
    report("reset, then start in its first cycle");

    // Dropped steps, then a frame outside the window
    jump_to(16'd300, 8'd255);
    clean_frame = 16'd301;
    start_cov(slot_of(6, 1'b0), 6, 3, StOk, 0, StepsPerFrame + 40 - 10);
    send_steps(1 + StepsPerFrame + 10);
    jump_to(16'd302, 8'd20);
    send_steps(20);
    jump_to(16'd304, 8'd40);
    send_steps(2);
    wait_done();
    report("dropped steps, frame outside");

    // Accepted while disabled, opens after the enable
    enable = 1'b0;
    repeat (4) @(negedge clk);
    jump_to(16'd400, 8'd0);
    clean_frame = 16'd400;
    start_cov(slot_of(13, 1'b1), 13, 1, StOk, 0, StepsPerFrame);
    repeat (40) @(negedge clk);
    enable = 1'b1;
    send_steps(StepsPerFrame + 1);
    wait_done();
    report("accepted while disabled");

    // Accepted in the cycle in which ENABLED clears
    jump_to(16'd450, 8'd0);
    clean_frame = 16'd450;
    @(negedge clk);
    enable = 1'b0;
    start_cov(slot_of(2, 1'b1), 2, 1, StOk, 0, StepsPerFrame, 1'b1);
    repeat (40) @(negedge clk);
    enable = 1'b1;
    send_steps(StepsPerFrame + 1);
    wait_done();
    report("accepted as ENABLED clears");

    // A frame preset back into the window stops at 256 N samples
    jump_to(16'd500, 8'd255);
    clean_frame = 16'd501;
    start_cov(slot_of(14, 1'b0), 14, 1, StOk, 0, StepsPerFrame);
    send_steps(201);
    jump_to(16'd501, 8'd0);
    send_steps(60);
    wait_done();
    report("frame preset inside the window");

    for (int unsigned round = 0; round < SoakRounds; round++) soak_case(round);

    full_scale_case();

    count = named_sent;
    if (blocks_written != blocks_expected) begin
      $display("ERROR: %0d blocks written, %0d expected", blocks_written, blocks_expected);
      errors++;
    end
    $display("covar: %0d blocks checked, %0d named beats sent, %0d cycles, %0d errors",
             blocks_written, count, cycle, errors);
    if (errors == 0) $display("PASS tb_gdb_covar");
    else $display("FAIL tb_gdb_covar");
    $finish;
  end

endmodule
