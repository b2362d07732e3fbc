// -----------------------------------------------------------------------------
// tb_gdb_mon.sv : monitor unit testbench with a wide-integer reference
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_mon;
  import gdb_pkg::*;

  localparam int PartMax = (1 << (CascW - 1)) - 1;
  localparam int PartMin = -(1 << (CascW - 1));
  localparam int unsigned FullFrames = 65535;
  localparam int unsigned WriteLatency = 20;
  localparam int unsigned SoakRounds = 12;

  typedef logic signed [127:0] wide_t;

  typedef enum int {
    RefIdle,
    RefArmed,
    RefOpen,
    RefClosed
  } ref_state_e;

  // Map fields of the monitored slots in a step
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
  gdb_mon_cmd_t cmd = '0;
  logic beat_valid = 1'b0;
  gdb_beat_t beat = '0;
  logic wr_req;
  logic [AxiAddrW-1:0] wr_addr;
  gdb_mon_block_t block;
  logic wr_done = 1'b0;
  logic wr_err = 1'b0;
  gdb_mon_stat_t stat;
  logic done;

  always #1.5625 clk = !clk;

  gdb_mon u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .start_i     (start),
      .cmd_i       (cmd),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .wr_req_o    (wr_req),
      .wr_addr_o   (wr_addr),
      .block_o     (block),
      .wr_done_i   (wr_done),
      .wr_err_i    (wr_err),
      .stat_o      (stat),
      .done_o      (done)
  );

  // ---------------------------------------------------------------------------
  // Stimulus controls
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  int unsigned gen_first_slot = 0;
  logic [SubW-1:0] gen_sub = '0;
  logic [CascFrameW-1:0] gen_frame = '0;
  logic [StepW-1:0] gen_step = '0;
  logic gen_bank = 1'b0;
  int unsigned gen_gap_pct = 0;
  int unsigned gen_degraded_pct = 12;
  bit gen_random_maps = 1'b1;
  bit gen_full_scale = 1'b0;
  bit gen_stop = 1'b0;

  // One clean step at the expected window start, bank flips with clean maps
  logic [CascFrameW-1:0] clean_frame = '0;
  bit flip_en = 1'b0;
  logic [CascFrameW-1:0] flip_frame[2];
  logic [StepW-1:0] flip_step[2];
  bit bad_en = 1'b0;
  logic [CascFrameW-1:0] bad_frame = '0;
  logic [StepW-1:0] bad_step = '0;

  int unsigned resp_delay = 4;
  bit resp_err = 1'b0;

  gdb_cplx24_t full_sum, full_ew, full_ns;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic signed [CascW-1:0] random_part();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    if (pick == 0) return CascW'(PartMin);
    if (pick == 1) return CascW'(PartMax);
    if (pick == 2) return CascW'(-PartMax);
    return CascW'($urandom);
  endfunction

  function automatic gdb_cplx24_t random_cplx();
    gdb_cplx24_t value;
    value.i = random_part();
    value.q = random_part();
    return value;
  endfunction

  function automatic bit gap_now();
    return $urandom_range(0, 99) < gen_gap_pct;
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

  // ---------------------------------------------------------------------------
  // Beat stream, one step at a time from the generator position
  // ---------------------------------------------------------------------------
  task automatic send_step();
    map_mode_e mode;
    int bad_role;
    int role;
    int unsigned slot;
    gdb_beat_t next;

    for (int f = 0; f < 2; f++) begin
      if (flip_en && gen_frame == flip_frame[f] && gen_step == flip_step[f]) gen_bank = !gen_bank;
    end
    if (bad_en && gen_frame == bad_frame && gen_step == bad_step) mode = MapBadOne;
    else if (gen_step == 0 && gen_frame == clean_frame) mode = MapClean;
    else if (flip_en && ((gen_frame == flip_frame[0] && gen_step == flip_step[0]) ||
                         (gen_frame == flip_frame[1] && gen_step == flip_step[1])))
      mode = MapClean;
    else mode = gen_random_maps ? MapRandom : MapClean;
    bad_role = $urandom_range(0, MonSlots - 1);

    for (int unsigned b = 0; b < NumBeats; b++) begin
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
      next.tag.cal       = 1'($urandom);
      for (int unsigned p = 0; p < NumPipes; p++) begin
        slot = 2 * b + p;
        role = int'(slot) - int'(gen_first_slot);
        next.data[p] = random_cplx();
        next.map[p] = random_map();
        if (role >= 0 && role < MonSlots) begin
          unique case (mode)
            MapClean:  next.map[p] = clean_map();
            MapBadOne: next.map[p] = (role == bad_role) ? bad_map() : clean_map();
            default:   next.map[p] = ($urandom_range(0, 1) == 0) ? clean_map() : bad_map();
          endcase
          if (gen_full_scale) begin
            next.data[p] = (role == 0) ? full_sum : (role == 1) ? full_ew : full_ns;
          end
        end
      end
      beat_valid = 1'b1;
      beat = next;
    end
    @(negedge clk);
    beat_valid = 1'b0;
    gen_step   = gen_step + 1'b1;
    if (gen_step == 0) gen_frame = gen_frame + 1'b1;
  endtask

  task automatic send_steps(input int unsigned count);
    for (int unsigned s = 0; s < count && !gen_stop; s++) send_step();
  endtask

  task automatic skip_steps(input int unsigned count);
    for (int unsigned s = 0; s < count; s++) begin
      gen_step = gen_step + 1'b1;
      if (gen_step == 0) gen_frame = gen_frame + 1'b1;
    end
  endtask

  task automatic jump_to(input logic [CascFrameW-1:0] frame, input logic [StepW-1:0] step);
    gen_frame = frame;
    gen_step  = step;
  endtask

  // ---------------------------------------------------------------------------
  // Reference: the window rules on plain wide integers
  // ---------------------------------------------------------------------------
  ref_state_e ref_state = RefIdle;
  int unsigned ref_first_slot;
  logic [SubW-1:0] ref_sub;
  int unsigned ref_frames;
  logic [AxiAddrW-1:0] ref_addr;
  bit ref_opened;
  logic [CascFrameW-1:0] ref_f0;
  logic ref_bank0, ref_last_bank;
  bit ref_first;
  bit ref_key_valid;
  logic [CascFrameW+StepW-1:0] ref_key;
  bit ref_check;
  bit [2:0] ref_got;
  bit ref_added;
  gdb_cplx24_t ref_value[3];
  wide_t ref_power, ref_ew_re, ref_ew_im, ref_ns_re, ref_ns_im;
  longint unsigned ref_samples, ref_degraded;
  bit ref_bank_changed, ref_mismatch, ref_aborted;
  longint unsigned ref_closed_at;
  bit ref_enable_prev = 1'b0;
  gdb_status_e ref_last_status = StPending;
  bit ref_done_due = 1'b0;

  function automatic wide_t wide(input logic signed [CascW-1:0] part);
    return wide_t'(part);
  endfunction

  task automatic ref_add_sample();
    gdb_cplx24_t s, e, n;
    s = ref_value[0];
    e = ref_value[1];
    n = ref_value[2];
    ref_power = ref_power + wide(s.i) * wide(s.i) + wide(s.q) * wide(s.q);
    ref_ew_re = ref_ew_re + wide(s.i) * wide(e.i) + wide(s.q) * wide(e.q);
    ref_ew_im = ref_ew_im + wide(s.q) * wide(e.i) - wide(s.i) * wide(e.q);
    ref_ns_re = ref_ns_re + wide(s.i) * wide(n.i) + wide(s.q) * wide(n.q);
    ref_ns_im = ref_ns_im + wide(s.q) * wide(n.i) - wide(s.i) * wide(n.q);
    ref_samples++;
  endtask

  task automatic ref_close();
    ref_state = RefClosed;
    ref_closed_at = cycle;
  endtask

  task automatic ref_beat(input gdb_beat_t b);
    logic [CascFrameW-1:0] offset;
    bit monitored;
    bit last_slot;
    int role;

    if (ref_state == RefArmed && b.tag.step == 0 && b.tag.beat == 0) begin
      ref_state     = RefOpen;
      ref_opened    = 1'b1;
      ref_f0        = b.tag.frame;
      ref_bank0     = b.tag.bank;
      ref_last_bank = b.tag.bank;
      ref_first     = 1'b1;
      ref_key_valid = 1'b0;
    end
    if (ref_state != RefOpen) return;
    offset = b.tag.frame - ref_f0;
    if (offset >= ref_frames) begin
      ref_close();
      return;
    end

    monitored = 1'b0;
    last_slot = 1'b0;
    for (int unsigned p = 0; p < NumPipes; p++) begin
      role = int'(2 * b.tag.beat + p) - int'(ref_first_slot);
      if (role >= 0 && role < MonSlots) monitored = 1'b1;
      if (role == MonSlots - 1) last_slot = 1'b1;
    end
    if (!monitored) return;

    if (!ref_key_valid || ref_key != {b.tag.frame, b.tag.step}) begin
      ref_key_valid = 1'b1;
      ref_key       = {b.tag.frame, b.tag.step};
      ref_check     = ref_first || b.tag.bank != ref_last_bank;
      ref_first     = 1'b0;
      ref_last_bank = b.tag.bank;
      ref_got       = '0;
      ref_added     = 1'b0;
    end
    if (b.tag.degraded) ref_degraded++;
    if (b.tag.bank != ref_bank0) ref_bank_changed = 1'b1;
    for (int unsigned p = 0; p < NumPipes; p++) begin
      role = int'(2 * b.tag.beat + p) - int'(ref_first_slot);
      if (role >= 0 && role < MonSlots) begin
        ref_value[role] = b.data[p];
        ref_got[role]   = 1'b1;
        if (ref_check && (!b.map[p].valid || b.map[p].user_sub != ref_sub)) ref_mismatch = 1'b1;
      end
    end
    if (ref_got == 3'b111 && !ref_added) begin
      ref_add_sample();
      ref_added = 1'b1;
    end
    if (last_slot && b.tag.step == StepsPerFrame - 1 && offset == ref_frames - 1) ref_close();
    else if (ref_samples == longint'(ref_frames) * StepsPerFrame) ref_close();
  endtask

  function automatic gdb_status_e ref_result();
    if (ref_aborted) return StAborted;
    if (ref_mismatch) return StMapMismatch;
    return StOk;
  endfunction

  function automatic gdb_mon_block_t ref_block();
    gdb_mon_block_t expected;
    expected              = '0;
    expected.status       = ref_result();
    expected.bank_changed = ref_bank_changed;
    expected.first_frame  = ref_opened ? ref_f0 : '0;
    expected.samples      = 32'(ref_samples);
    expected.degraded     = 32'(ref_degraded);
    expected.power        = ref_power;
    expected.ew_re        = ref_ew_re;
    expected.ew_im        = ref_ew_im;
    expected.ns_re        = ref_ns_re;
    expected.ns_im        = ref_ns_im;
    return expected;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_state       = RefIdle;
      ref_enable_prev = 1'b0;
      ref_last_status = StPending;
    end else begin
      if (beat_valid) ref_beat(beat);
      if (ref_enable_prev && !enable && (ref_state == RefArmed || ref_state == RefOpen)) begin
        ref_aborted = 1'b1;
        ref_close();
      end
      if (ref_state == RefClosed && wr_done) begin
        ref_state       = RefIdle;
        ref_last_status = wr_err ? StBusError : ref_result();
        ref_done_due    = 1'b1;
      end
      if (ref_state == RefIdle && start) begin
        ref_state        = RefArmed;
        ref_first_slot   = cmd.first_slot;
        ref_sub          = cmd.sub;
        ref_frames       = cmd.frames;
        ref_addr         = cmd.addr;
        ref_opened       = 1'b0;
        ref_power        = '0;
        ref_ew_re        = '0;
        ref_ew_im        = '0;
        ref_ns_re        = '0;
        ref_ns_im        = '0;
        ref_samples      = 0;
        ref_degraded     = 0;
        ref_bank_changed = 1'b0;
        ref_mismatch     = 1'b0;
        ref_aborted      = 1'b0;
      end
      ref_enable_prev = enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Write responder and port checks
  // ---------------------------------------------------------------------------
  int unsigned resp_wait = 0;
  bit resp_busy = 1'b0;
  bit wr_req_prev = 1'b0;
  bit late_reported = 1'b0;
  int unsigned blocks_written = 0;
  int unsigned done_count = 0;
  int unsigned done_mark = 0;
  int unsigned blocks_expected = 0;
  gdb_mon_block_t last_block;

  // Intended outcome of the current case, checked against the reference too
  bit want_any = 1'b0;
  gdb_status_e want_status = StOk;
  int want_bank_changed = -1;
  longint want_samples = -1;

  task automatic check_block();
    gdb_mon_block_t expected;
    expected = ref_block();
    blocks_written++;
    last_block = block;
    if (ref_state != RefClosed) begin
      $display("ERROR %0d: write request while the reference window is not closed", cycle);
      errors++;
      return;
    end
    if (cycle - ref_closed_at > WriteLatency) begin
      $display("ERROR %0d: write request %0d cycles after the window closed", cycle,
               cycle - ref_closed_at);
      errors++;
    end
    if (wr_addr != ref_addr) begin
      $display("ERROR %0d: write address %h, expected %h", cycle, wr_addr, ref_addr);
      errors++;
    end
    if (block !== expected) begin
      $display("ERROR %0d: result block differs", cycle);
      $display("  status   %h expected %h", block.status, expected.status);
      $display("  bank     %0d expected %0d", block.bank_changed, expected.bank_changed);
      $display("  frame    %0d expected %0d", block.first_frame, expected.first_frame);
      $display("  samples  %0d expected %0d", block.samples, expected.samples);
      $display("  degraded %0d expected %0d", block.degraded, expected.degraded);
      $display("  power    %h expected %h", block.power, expected.power);
      $display("  ew_re    %h expected %h", block.ew_re, expected.ew_re);
      $display("  ew_im    %h expected %h", block.ew_im, expected.ew_im);
      $display("  ns_re    %h expected %h", block.ns_re, expected.ns_re);
      $display("  ns_im    %h expected %h", block.ns_im, expected.ns_im);
      errors++;
    end
    if (!want_any && expected.status != want_status ||
        (want_bank_changed >= 0 && expected.bank_changed != want_bank_changed[0]) ||
        (want_samples >= 0 && longint'(expected.samples) != want_samples)) begin
      $display("ERROR %0d: case meant status %h bank %0d samples %0d, reference has %h %0d %0d",
               cycle, want_status, want_bank_changed, want_samples, expected.status,
               expected.bank_changed, expected.samples);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    wr_done = 1'b0;
    wr_err  = 1'b0;
    if (!rst_n) begin
      resp_busy   = 1'b0;
      wr_req_prev = 1'b0;
    end else begin
      if (wr_req && !wr_req_prev) check_block();
      if (wr_req && !resp_busy) begin
        resp_busy = 1'b1;
        resp_wait = resp_delay;
      end
      if (resp_busy) begin
        if (resp_wait == 0) begin
          wr_done   = 1'b1;
          wr_err    = resp_err;
          resp_busy = 1'b0;
        end else begin
          resp_wait--;
        end
      end
      if (ref_state == RefClosed && !wr_req && cycle - ref_closed_at > WriteLatency &&
          !late_reported) begin
        $display("ERROR %0d: no write request after the window closed", cycle);
        late_reported = 1'b1;
        errors++;
      end
      if (wr_req && ref_state != RefClosed) begin
        $display("ERROR %0d: write request held outside a closed window", cycle);
        errors++;
      end
      if (stat.busy != (ref_state != RefIdle)) begin
        $display("ERROR %0d: MON_BUSY %0d, reference state %s", cycle, stat.busy, ref_state.name());
        errors++;
      end
      if (done != ref_done_due) begin
        $display("ERROR %0d: done %0d, expected %0d", cycle, done, ref_done_due);
        errors++;
      end
      if (done && stat.status != ref_last_status) begin
        $display("ERROR %0d: MON_STATUS %h, expected %h", cycle, stat.status, ref_last_status);
        errors++;
      end
      if (!stat.busy && stat.status != ref_last_status) begin
        $display("ERROR %0d: MON_STATUS %h while idle, expected %h", cycle, stat.status,
                 ref_last_status);
        errors++;
      end
      if (done) done_count++;
      ref_done_due = 1'b0;
      wr_req_prev  = wr_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Case helpers
  // ---------------------------------------------------------------------------
  task automatic start_mon(input int unsigned first_slot, input int unsigned frames,
                           input gdb_status_e status, input int bank_changed, input longint samples,
                           input bit now = 1'b0);
    gen_first_slot = first_slot;
    gen_sub = SubW'($urandom);
    want_status = status;
    want_bank_changed = bank_changed;
    want_samples = samples;
    late_reported = 1'b0;
    blocks_expected++;
    done_mark = done_count;
    if (!now) @(negedge clk);
    start = 1'b1;
    cmd.first_slot = SlotW'(first_slot);
    cmd.sub = gen_sub;
    cmd.frames = MonFramesW'(frames);
    cmd.addr = AxiAddrW'($urandom) & ~AxiAddrW'(15);
    @(negedge clk);
    start = 1'b0;
    cmd   = $bits(gdb_mon_cmd_t)'({$urandom, $urandom, $urandom});
  endtask

  task automatic wait_done();
    int unsigned timeout;
    timeout = 0;
    while (done_count == done_mark) begin
      @(negedge clk);
      timeout++;
      if (timeout > 2 * StepCycles * StepsPerFrame) begin
        $display("ERROR %0d: no done", cycle);
        errors++;
        return;
      end
    end
  endtask

  task automatic report(input string name);
    $display("case %-32s status %h bank %0d frame %5d samples %6d degraded %5d  %s", name,
             last_block.status, last_block.bank_changed, last_block.first_frame,
             last_block.samples, last_block.degraded, errors == 0 ? "ok" : "errors");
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

  function automatic int unsigned odd_slot();
    return 2 * $urandom_range(0, NumBeats - 2) + 1;
  endfunction

  function automatic int unsigned even_slot();
    return 2 * $urandom_range(0, NumBeats - 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Random windows, outcome from the reference alone
  // ---------------------------------------------------------------------------
  typedef enum int {
    SoakPlain,
    SoakDisable,
    SoakOutside,
    SoakPreset
  } soak_e;

  task automatic soak_tail(input soak_e plan, input logic [CascFrameW-1:0] first,
                           input int unsigned frames, input int unsigned sent);
    unique case (plan)
      SoakOutside: begin
        jump_to(first + 16'(frames) + 16'($urandom_range(0, 3)), 8'($urandom_range(0, 255)));
        send_steps(1);
      end
      SoakPreset: begin
        jump_to(first, 8'($urandom_range(0, sent - 1)));
        send_steps(StepsPerFrame);
        if (frames > 1) begin
          jump_to(first + 16'(frames - 1), 8'd0);
          send_steps(StepsPerFrame);
        end
      end
      default: begin
        send_steps(StepsPerFrame - sent);
        if (frames > 1) begin
          jump_to(first + 16'(frames - 1), 8'd0);
          send_steps(StepsPerFrame);
        end
      end
    endcase
  endtask

  task automatic soak_case(input int unsigned round);
    soak_e plan;
    logic [CascFrameW-1:0] first;
    int unsigned frames;
    int unsigned sent;
    int unsigned disable_after;

    plan = soak_e'($urandom_range(0, 3));
    first = CascFrameW'($urandom);
    frames = ($urandom_range(0, 2) == 0) ? $urandom_range(2, 65535) : 1;
    sent = $urandom_range(1, StepsPerFrame - 1);
    disable_after = $urandom_range(0, 300_000);
    gen_gap_pct = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 30);
    resp_delay = $urandom_range(0, 40);
    resp_err = $urandom_range(0, 4) == 0;
    set_flips(1'($urandom_range(0, 1)), first, 8'($urandom_range(1, 255)), first, 8'($urandom_range(
              1, 255)));
    clean_frame = first;
    bad_en = $urandom_range(0, 2) == 0;
    bad_frame = first;
    bad_step = flip_en && $urandom_range(0, 1) == 0 ? flip_step[0] : 8'd0;
    jump_to(first - 1'b1, 8'($urandom_range(200, 255)));

    start_mon($urandom_range(0, NumSlots - MonSlots), frames, StOk, -1, -1);
    want_any = 1'b1;
    send_steps(StepsPerFrame - gen_step);
    send_steps(sent);
    if (plan == SoakDisable) begin
      fork
        soak_tail(SoakPlain, first, frames, sent);
        begin
          repeat (disable_after) @(negedge clk);
          enable   = 1'b0;
          gen_stop = 1'b1;
        end
      join
      gen_stop = 1'b0;
      repeat (4) @(negedge clk);
      enable = 1'b1;
    end else begin
      soak_tail(plan, first, frames, sent);
    end
    wait_done();
    want_any = 1'b0;
    bad_en = 1'b0;
    gen_gap_pct = 0;
    resp_delay = 4;
    resp_err = 1'b0;
    set_flips(1'b0, '0, '0, '0, '0);
    report($sformatf("random %0d, %s, N = %0d", round, plan.name(), frames));
  endtask

  // ---------------------------------------------------------------------------
  // Full-scale window at the largest frame count
  // ---------------------------------------------------------------------------
  // The window runs its first and last frames on the beat stream. The sums and
  // sample count of the 65,533 frames between are preloaded, from the
  // reference, into the accumulators of both.
  task automatic full_scale_case();
    wide_t per_power, per_ew_re, per_ew_im, per_ns_re, per_ns_im;
    longint unsigned skipped;
    wide_t limit71;
    gdb_mon_block_t expected;
    gdb_mon_block_t preload;

    full_sum.i = CascW'(PartMin);
    full_sum.q = CascW'(PartMin);
    full_ew.i = CascW'(PartMin);
    full_ew.q = CascW'(PartMin);
    full_ns.i = CascW'(PartMax);
    full_ns.q = CascW'(PartMin);
    per_power = wide(full_sum.i) * wide(full_sum.i) + wide(full_sum.q) * wide(full_sum.q);
    per_ew_re = wide(full_sum.i) * wide(full_ew.i) + wide(full_sum.q) * wide(full_ew.q);
    per_ew_im = wide(full_sum.q) * wide(full_ew.i) - wide(full_sum.i) * wide(full_ew.q);
    per_ns_re = wide(full_sum.i) * wide(full_ns.i) + wide(full_sum.q) * wide(full_ns.q);
    per_ns_im = wide(full_sum.q) * wide(full_ns.i) - wide(full_sum.i) * wide(full_ns.q);

    gen_full_scale = 1'b1;
    gen_random_maps = 1'b0;
    jump_to(16'hfff0, 8'd250);
    clean_frame = 16'hfff1;
    start_mon(even_slot(), FullFrames, StOk, 0, longint'(FullFrames) * StepsPerFrame);
    send_steps(7);

    // Frames 1 to 65,533 of the window
    skipped = longint'(FullFrames - 2) * StepsPerFrame + StepsPerFrame - 1;
    repeat (WriteLatency) @(negedge clk);
    ref_power += per_power * wide_t'(skipped);
    ref_ew_re += per_ew_re * wide_t'(skipped);
    ref_ew_im += per_ew_im * wide_t'(skipped);
    ref_ns_re += per_ns_re * wide_t'(skipped);
    ref_ns_im += per_ns_im * wide_t'(skipped);
    ref_samples += skipped;
    preload = ref_block();
    u_dut.u_mac.sums_q.power = MonAccW'(preload.power);
    u_dut.u_mac.sums_q.ew_re = MonAccW'(preload.ew_re);
    u_dut.u_mac.sums_q.ew_im = MonAccW'(preload.ew_im);
    u_dut.u_mac.sums_q.ns_re = MonAccW'(preload.ns_re);
    u_dut.u_mac.sums_q.ns_im = MonAccW'(preload.ns_im);
    u_dut.samples_q = 32'(ref_samples);

    // Last frame, 16'hfff1 + 65,534 wraps to 16'hffef
    jump_to(16'hffef, 8'd0);
    send_steps(StepsPerFrame);
    wait_done();

    // Closed form of the full window, and the width it needs
    expected = ref_block();
    limit71  = wide_t'(1) <<< 70;
    if (wide_t'(last_block.power) != per_power * wide_t'(longint'(FullFrames) * StepsPerFrame) ||
        wide_t'(last_block.ew_re) != per_ew_re * wide_t'(longint'(FullFrames) * StepsPerFrame) ||
        wide_t'(last_block.ns_im) != per_ns_im * wide_t'(longint'(FullFrames) * StepsPerFrame) ||
        !(wide_t'(last_block.ew_re) >= limit71) || !(wide_t'(last_block.ns_im) < -limit71) ||
        expected.samples != 32'(longint'(FullFrames) * StepsPerFrame)) begin
      $display("ERROR %0d: full-scale sums are not the closed form", cycle);
      errors++;
    end
    $display("full scale: power %0d ew_re %0d ns_im %0d over %0d samples", $signed(
                                                                               last_block.power),
             $signed(last_block.ew_re), $signed(last_block.ns_im), last_block.samples);
    report("full scale, N = 65,535");
    gen_full_scale  = 1'b0;
    gen_random_maps = 1'b1;
  endtask

  // Cycle watchdog, about four times the length of a passing run
  localparam int unsigned WatchdogCycles = 44_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned written;
    int unsigned first_slot;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable = 1'b1;

    // Even first slot, then an odd one started in the cycle after done
    jump_to(16'd100, 8'd250);
    clean_frame = 16'd101;
    start_mon(even_slot(), 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(6 + 2 * StepsPerFrame + 1);
      begin
        wait_done();
        report("even first slot");
        clean_frame = 16'd102;
        start_mon(odd_slot(), 1, StOk, 0, StepsPerFrame);
        wait_done();
        report("odd first slot, cycle after done");
      end
    join

    // Started in the cycle of done
    jump_to(16'd110, 8'd255);
    clean_frame = 16'd111;
    start_mon(odd_slot(), 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(2 * StepsPerFrame + 2);
      begin
        wait (done_count != done_mark);
        report("odd first slot");
        clean_frame = 16'd112;
        start_mon(even_slot(), 1, StOk, 0, StepsPerFrame, 1'b1);
        wait_done();
        report("even first slot, cycle of done");
      end
    join

    // Last first slot, two frames with gaps, a bank change and back
    gen_gap_pct = 20;
    jump_to(16'd120, 8'd255);
    clean_frame = 16'd121;
    set_flips(1'b1, 16'd121, 8'd100, 16'd122, 8'd30);
    start_mon(2301, 2, StOk, 1, 2 * StepsPerFrame);
    send_steps(2 * StepsPerFrame + 2);
    wait_done();
    report("first slot 2,301, bank change");
    gen_gap_pct = 0;

    // First slot 0 opens on a monitored beat, bad map after a bank change
    jump_to(16'd130, 8'd255);
    clean_frame = 16'd131;
    set_flips(1'b1, 16'd131, 8'd60, 16'd131, 8'd61);
    bad_en = 1'b1;
    bad_frame = 16'd131;
    bad_step = 8'd60;
    start_mon(0, 1, StMapMismatch, 1, StepsPerFrame);
    send_steps(StepsPerFrame + 2);
    wait_done();
    report("map mismatch after bank change");
    set_flips(1'b0, '0, '0, '0, '0);

    // Bad map at the first step
    jump_to(16'd140, 8'd255);
    clean_frame = 16'd141;
    bad_frame = 16'd141;
    bad_step = 8'd0;
    start_mon(odd_slot(), 1, StMapMismatch, 0, StepsPerFrame);
    send_steps(StepsPerFrame + 2);
    wait_done();
    report("map mismatch at first step");

    // Bad map on a step that is not checked
    gen_random_maps = 1'b0;
    jump_to(16'd150, 8'd255);
    clean_frame = 16'd151;
    bad_frame = 16'd151;
    bad_step = 8'd1;
    start_mon(even_slot(), 1, StOk, 0, StepsPerFrame);
    send_steps(StepsPerFrame + 2);
    wait_done();
    report("bad map on an unchecked step");
    bad_en = 1'b0;
    gen_random_maps = 1'b1;

    // Abort before the window
    jump_to(16'd200, 8'd100);
    start_mon(even_slot(), 1, StAborted, 0, 0);
    send_steps(50);
    enable = 1'b0;
    repeat (3) @(negedge clk);
    enable = 1'b1;
    wait_done();
    report("abort before the window");

    // Abort inside, in the cycle of a beat
    jump_to(16'd210, 8'd250);
    clean_frame = 16'd211;
    start_mon(2 * $urandom_range(901, NumBeats - 2) + 1, 2, StAborted, 0, StepsPerFrame + 77);
    fork
      send_steps(6 + StepsPerFrame + 78);
      begin
        wait (gen_frame == 16'd212 && gen_step == 8'd77 && beat_valid && beat.tag.beat == 11'd900);
        enable   = 1'b0;
        gen_stop = 1'b1;
      end
    join
    gen_stop = 1'b0;
    wait_done();
    enable = 1'b1;
    report("abort inside the window");

    // Disable in the cycle of the closing beat, then while the last sample drains
    for (int unsigned wait_cycles = 0; wait_cycles < 5; wait_cycles += 4) begin
      jump_to(16'd250 + 16'(wait_cycles), 8'd255);
      clean_frame = 16'd251 + 16'(wait_cycles);
      first_slot  = odd_slot();
      start_mon(first_slot, 1, StOk, 0, StepsPerFrame);
      fork
        send_steps(StepsPerFrame + 2);
        begin
          wait (gen_step == 8'd255 && gen_frame == clean_frame && beat_valid &&
                beat.tag.beat == BeatW'((first_slot + 2) / 2));
          repeat (wait_cycles) @(negedge clk);
          enable   = 1'b0;
          gen_stop = 1'b1;
        end
      join
      gen_stop = 1'b0;
      wait_done();
      enable = 1'b1;
      report(wait_cycles == 0 ? "disable with the closing beat" : "disable while draining");
    end

    // Disable while the write waits
    jump_to(16'd220, 8'd255);
    clean_frame = 16'd221;
    resp_delay  = 300;
    start_mon(odd_slot(), 1, StOk, 0, StepsPerFrame);
    fork
      send_steps(StepsPerFrame + 2);
      begin
        wait (wr_req === 1'b1);
        repeat (20) @(negedge clk);
        enable = 1'b0;
        repeat (30) @(negedge clk);
        enable = 1'b1;
        wait_done();
      end
    join
    resp_delay = 4;
    report("disable while the write waits");

    // Write error response
    jump_to(16'd230, 8'd255);
    clean_frame = 16'd231;
    resp_err = 1'b1;
    start_mon(even_slot(), 1, StOk, 0, StepsPerFrame);
    send_steps(StepsPerFrame + 2);
    wait_done();
    resp_err = 1'b0;
    if (stat.status != StBusError) begin
      $display("ERROR %0d: MON_STATUS %h after SLVERR", cycle, stat.status);
      errors++;
    end
    report("write error response");

    // Reset during a window abandons it without a write
    jump_to(16'd240, 8'd255);
    clean_frame = 16'd241;
    written = blocks_written;
    start_mon(odd_slot(), 1, StOk, 0, StepsPerFrame);
    blocks_expected--;
    send_steps(121);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (wr_req !== 1'b0 || stat.busy !== 1'b0 || done !== 1'b0) begin
      $display("ERROR %0d: reset left wr_req %b busy %b done %b", cycle, wr_req, stat.busy, done);
      errors++;
    end
    rst_n = 1'b1;
    send_steps(StepsPerFrame);
    if (blocks_written != written || stat.busy !== 1'b0 || stat.status != StPending) begin
      $display("ERROR %0d: the mon abandoned by reset wrote or stayed busy", cycle);
      errors++;
    end
    $display("case %-32s no write, MON_BUSY %0d", "reset during a window", stat.busy);

    // Dropped steps, then a frame outside the window
    jump_to(16'd300, 8'd255);
    clean_frame = 16'd301;
    start_mon(even_slot(), 3, StOk, 0, StepsPerFrame + 40 - 10);
    send_steps(1 + StepsPerFrame + 10);
    skip_steps(10);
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
    start_mon(odd_slot(), 1, StOk, 0, StepsPerFrame);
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
    start_mon(even_slot(), 1, StOk, 0, StepsPerFrame, 1'b1);
    repeat (40) @(negedge clk);
    enable = 1'b1;
    send_steps(StepsPerFrame + 1);
    wait_done();
    report("accepted as ENABLED clears");

    // A frame preset back into the window stops at 256 N samples
    jump_to(16'd500, 8'd255);
    clean_frame = 16'd501;
    start_mon(even_slot(), 1, StOk, 0, StepsPerFrame);
    send_steps(201);
    jump_to(16'd501, 8'd0);
    send_steps(60);
    wait_done();
    report("frame preset inside the window");

    for (int unsigned round = 0; round < SoakRounds; round++) soak_case(round);

    full_scale_case();

    if (blocks_written != blocks_expected) begin
      $display("ERROR: %0d blocks written, %0d expected", blocks_written, blocks_expected);
      errors++;
    end
    $display("mon: %0d blocks checked, %0d errors", blocks_written, errors);
    if (errors == 0) $display("PASS tb_gdb_mon");
    else $display("FAIL tb_gdb_mon");
    $finish;
  end

endmodule
