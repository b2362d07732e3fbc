// -----------------------------------------------------------------------------
// gdb_covar.sv : covariance window, capture and result stream
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_covar
  import gdb_pkg::*;
  import gdb_covar_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           enable_i,
    input  logic           start_i,
    input  gdb_cov_cmd_t   cmd_i,
    input  logic           beat_valid_i,
    // The start flag, swap fields, bins and gains are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_beat_t      beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gdb_cov_wr_t    wr_o,
    output logic           entry_valid_o,
    output gdb_cov_entry_t entry_o,
    input  logic           entry_ready_i,
    input  logic           wr_done_i,
    input  logic           wr_err_i,
    output gdb_cov_stat_t  stat_o,
    output logic           done_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned SamplesW = CovFramesW + $clog2(StepsPerFrame);
  localparam int unsigned LastStep = StepsPerFrame - 1;

  gdb_covar_state_e state_d, state_q;
  logic idle, armed, open, drain, write;

  assign idle  = state_q == CovIdle;
  assign armed = state_q == CovArmed;
  assign open  = state_q == CovOpen;
  assign drain = state_q == CovDrain;
  assign write = state_q == CovWrite;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic [SlotW-1:0] first_slot_q;
  logic [CovSlotsW-1:0] slots_q;
  logic [CovFramesW-1:0] frames_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [BeatW-1:0] first_beat_q;
  logic [CovOffsetW-1:0] last_offset_q;
  logic [CovEntriesW-1:0] entries_q;
  logic odd_q, last_odd_q;
  logic [SlotW-1:0] last_slot;
  logic enable_q;
  logic accept;

  assign accept    = idle && start_i;
  assign last_slot = cmd_i.first_slot + SlotW'(cmd_i.slots) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_slot_q  <= '0;
      slots_q       <= CovSlotsW'(CovMinSlots);
      frames_q      <= '0;
      addr_q        <= '0;
      first_beat_q  <= '0;
      last_offset_q <= '0;
      entries_q     <= cov_pairs(CovSlotsW'(CovMinSlots));
      odd_q         <= 1'b0;
      last_odd_q    <= 1'b0;
    end else if (accept) begin
      first_slot_q  <= cmd_i.first_slot;
      slots_q       <= cmd_i.slots;
      frames_q      <= cmd_i.frames;
      addr_q        <= cmd_i.addr;
      first_beat_q  <= BeatW'(cmd_i.first_slot >> 1);
      last_offset_q <= CovOffsetW'((last_slot >> 1) - (cmd_i.first_slot >> 1));
      entries_q     <= cov_pairs(cmd_i.slots);
      odd_q         <= cmd_i.first_slot[0];
      last_odd_q    <= last_slot[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Window position of the beat
  // ---------------------------------------------------------------------------
  logic [CascFrameW-1:0] f0_d, f0_q;
  logic open_bank_d, open_bank_q;
  logic open_cal_d, open_cal_q;
  logic [CascFrameW-1:0] frame_offset;
  logic [BeatW-1:0] beat_offset;
  logic [CovOffsetW-1:0] offset;
  logic in_frames, last_frame;
  logic open_now, take, outside;
  logic named, is_first, is_last;

  assign frame_offset = beat_i.tag.frame - f0_q;
  assign in_frames    = frame_offset < CascFrameW'(frames_q);
  assign last_frame   = frame_offset == CascFrameW'(frames_q) - 1'b1;

  assign open_now     = armed && beat_valid_i && beat_i.tag.step == '0 && beat_i.tag.beat == '0;
  assign take         = beat_valid_i && (open_now || (open && in_frames));
  assign outside      = beat_valid_i && open && !in_frames;

  assign beat_offset  = beat_i.tag.beat - first_beat_q;
  assign offset       = CovOffsetW'(beat_offset);
  assign named        = take && beat_offset <= BeatW'(last_offset_q);
  assign is_first     = beat_offset == '0;
  assign is_last      = beat_offset == BeatW'(last_offset_q);

  // ---------------------------------------------------------------------------
  // Step of the named beats
  // ---------------------------------------------------------------------------
  // A step is integrated when its named beats arrive in order under one
  // frame and step number
  logic have_d, have_q;
  logic whole_d, whole_q;
  logic [CovOffsetW-1:0] next_d, next_q;
  logic [CascFrameW-1:0] key_frame_q;
  logic [StepW-1:0] key_step_q;
  logic same_key, new_step, whole_now, step_done;

  assign same_key  = have_q && key_frame_q == beat_i.tag.frame && key_step_q == beat_i.tag.step;
  assign new_step  = named && (is_first || !same_key);
  assign whole_now = is_first || (whole_q && same_key && offset == next_q);
  assign step_done = named && is_last && whole_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_frame_q <= '0;
      key_step_q  <= '0;
    end else if (named) begin
      key_frame_q <= beat_i.tag.frame;
      key_step_q  <= beat_i.tag.step;
    end
  end

  // ---------------------------------------------------------------------------
  // Map check, bank, calibration and degraded flags
  // ---------------------------------------------------------------------------
  logic first_step_d, first_step_q;
  logic last_bank_d, last_bank_q;
  logic check_d, check_q;
  logic [SubW-1:0] sub_q;
  logic [SubW-1:0] ref_sub;
  logic win_bank, win_cal;
  logic check_now, check;
  logic [NumPipes-1:0] slot_bad, slot_mask;
  logic map_bad;

  assign win_bank  = open_now ? beat_i.tag.bank : open_bank_q;
  assign win_cal   = open_now ? beat_i.tag.cal : open_cal_q;
  assign check_now = first_step_q || beat_i.tag.bank != last_bank_q;
  assign check     = new_step ? check_now : check_q;

  // The sub-channel of slot s0 is the reference, from the first named beat
  assign ref_sub   = is_first ? beat_i.map[odd_q].user_sub : sub_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      slot_bad[p] = !beat_i.map[p].valid || beat_i.map[p].user_sub != ref_sub;
    end
    slot_mask[0] = !(is_first && odd_q);
    slot_mask[1] = !(is_last && !last_odd_q);
  end

  assign map_bad = named && check && |(slot_bad & slot_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_q <= '0;
    end else if (named && is_first) begin
      sub_q <= beat_i.map[odd_q].user_sub;
    end
  end

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic [SamplesW-1:0] samples_d, samples_q;
  logic [CountW-1:0] degraded_d, degraded_q;
  logic [SamplesW-1:0] sample_limit;
  logic bank_changed_d, bank_changed_q;
  logic cal_changed_d, cal_changed_q;
  logic mismatch_d, mismatch_q;
  logic aborted_d, aborted_q;
  logic close_last, close_full, close_now;
  logic abort;
  logic pipe_busy;
  logic read_start;
  gdb_status_e result;
  gdb_status_e status_d, status_q;
  logic done_d, done_q;

  assign sample_limit = SamplesW'(frames_q) * SamplesW'(StepsPerFrame);

  assign close_last = named && is_last && beat_i.tag.step == StepW'(LastStep) && last_frame;
  assign close_full = step_done && samples_q + 1'b1 == sample_limit;
  assign close_now = outside || close_last || close_full;
  assign abort = enable_q && !enable_i && (armed || open) && !close_now;
  assign read_start = drain && !pipe_busy;

  assign result = aborted_q ? StAborted : mismatch_q ? StMapMismatch : StOk;

  always_comb begin
    state_d        = state_q;
    f0_d           = f0_q;
    open_bank_d    = open_bank_q;
    open_cal_d     = open_cal_q;
    last_bank_d    = last_bank_q;
    first_step_d   = first_step_q;
    have_d         = have_q;
    whole_d        = whole_q;
    next_d         = next_q;
    check_d        = check_q;
    samples_d      = samples_q;
    degraded_d     = degraded_q;
    bank_changed_d = bank_changed_q;
    cal_changed_d  = cal_changed_q;
    mismatch_d     = mismatch_q;
    aborted_d      = aborted_q;
    status_d       = status_q;
    done_d         = 1'b0;

    // New window
    if (accept) begin
      state_d        = CovArmed;
      f0_d           = '0;
      open_bank_d    = 1'b0;
      open_cal_d     = 1'b0;
      last_bank_d    = 1'b0;
      first_step_d   = 1'b1;
      have_d         = 1'b0;
      whole_d        = 1'b0;
      next_d         = '0;
      check_d        = 1'b0;
      samples_d      = '0;
      degraded_d     = '0;
      bank_changed_d = 1'b0;
      cal_changed_d  = 1'b0;
      mismatch_d     = 1'b0;
      aborted_d      = 1'b0;
    end

    // Opening beat
    if (open_now) begin
      state_d     = CovOpen;
      f0_d        = beat_i.tag.frame;
      open_bank_d = beat_i.tag.bank;
      open_cal_d  = beat_i.tag.cal;
    end

    // Named beats
    if (new_step) begin
      last_bank_d  = beat_i.tag.bank;
      first_step_d = 1'b0;
      check_d      = check_now;
    end
    if (named) begin
      have_d  = !is_last;
      whole_d = !is_last && whole_now;
      next_d  = offset + 1'b1;
      if (beat_i.tag.degraded) degraded_d = degraded_q + 1'b1;
      if (beat_i.tag.bank != win_bank) bank_changed_d = 1'b1;
      if (beat_i.tag.cal != win_cal) cal_changed_d = 1'b1;
    end
    if (map_bad) mismatch_d = 1'b1;
    if (step_done) samples_d = samples_q + 1'b1;

    // Window end
    if (close_now) state_d = CovDrain;
    if (abort) begin
      state_d   = CovDrain;
      aborted_d = 1'b1;
    end
    if (read_start) state_d = CovWrite;

    // Header write response
    if (write && wr_done_i) begin
      state_d  = CovIdle;
      status_d = wr_err_i ? StBusError : result;
      done_d   = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CovIdle;
      f0_q           <= '0;
      open_bank_q    <= 1'b0;
      open_cal_q     <= 1'b0;
      last_bank_q    <= 1'b0;
      first_step_q   <= 1'b0;
      have_q         <= 1'b0;
      whole_q        <= 1'b0;
      next_q         <= '0;
      check_q        <= 1'b0;
      samples_q      <= '0;
      degraded_q     <= '0;
      bank_changed_q <= 1'b0;
      cal_changed_q  <= 1'b0;
      mismatch_q     <= 1'b0;
      aborted_q      <= 1'b0;
      status_q       <= StPending;
      done_q         <= 1'b0;
    end else begin
      state_q        <= state_d;
      f0_q           <= f0_d;
      open_bank_q    <= open_bank_d;
      open_cal_q     <= open_cal_d;
      last_bank_q    <= last_bank_d;
      first_step_q   <= first_step_d;
      have_q         <= have_d;
      whole_q        <= whole_d;
      next_q         <= next_d;
      check_q        <= check_d;
      samples_q      <= samples_d;
      degraded_q     <= degraded_d;
      bank_changed_q <= bank_changed_d;
      cal_changed_q  <= cal_changed_d;
      mismatch_q     <= mismatch_d;
      aborted_q      <= aborted_d;
      status_q       <= status_d;
      done_q         <= done_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture and pairs
  // ---------------------------------------------------------------------------
  logic seq_valid, seq_busy;
  gdb_covar_pair_t seq_pair;
  gdb_cplx24_t seq_a, seq_b;

  gdb_covar_seq u_seq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .odd_i    (odd_q),
      .slots_i  (slots_q),
      .capture_i(named),
      .offset_i (offset),
      .data_i   (beat_i.data),
      .run_i    (step_done),
      .first_i  (samples_q == '0),
      .valid_o  (seq_valid),
      .pair_o   (seq_pair),
      .a_o      (seq_a),
      .b_o      (seq_b),
      .busy_o   (seq_busy)
  );

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic mul_valid, mul_busy;
  gdb_covar_pair_t mul_pair;
  gdb_covar_prod_t mul_prod;

  gdb_covar_cmul u_cmul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seq_valid),
      .pair_i (seq_pair),
      .a_i    (seq_a),
      .b_i    (seq_b),
      .valid_o(mul_valid),
      .pair_o (mul_pair),
      .prod_o (mul_prod),
      .busy_o (mul_busy)
  );

  // ---------------------------------------------------------------------------
  // Sums and entry stream
  // ---------------------------------------------------------------------------
  logic acc_busy;

  gdb_covar_acc u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (mul_valid),
      .pair_i       (mul_pair),
      .prod_i       (mul_prod),
      .read_start_i (read_start),
      .entries_i    (entries_q),
      .empty_i      (samples_q == '0),
      .entry_valid_o(entry_valid_o),
      .entry_o      (entry_o),
      .entry_ready_i(entry_ready_i),
      .busy_o       (acc_busy)
  );

  assign pipe_busy = seq_busy || mul_busy || acc_busy;

  // ---------------------------------------------------------------------------
  // Result request and status
  // ---------------------------------------------------------------------------
  always_comb begin
    wr_o                     = '0;
    wr_o.valid               = write;
    wr_o.addr                = addr_q;
    wr_o.entries             = entries_q;
    wr_o.header.status       = result;
    wr_o.header.bank_changed = bank_changed_q;
    wr_o.header.cal_changed  = cal_changed_q;
    wr_o.header.slots        = 8'(slots_q);
    wr_o.header.first_slot   = 16'(first_slot_q);
    wr_o.header.first_frame  = f0_q;
    wr_o.header.samples      = CountW'(samples_q);
    wr_o.header.degraded     = degraded_q;
  end

  assign stat_o.busy   = !idle;
  assign stat_o.status = status_q;
  assign done_o        = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Entry beats moved in the current request
  logic [CovEntriesW-1:0] sent_q;
  logic entry_move;

  assign entry_move = entry_valid_o && entry_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (read_start) begin
      sent_q <= '0;
    end else if (entry_move) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  // Length of the product run into the accumulator
  logic [CovEntriesW-1:0] run_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_length_q <= '0;
    end else if (mul_valid) begin
      run_length_q <= run_length_q + 1'b1;
    end else begin
      run_length_q <= '0;
    end
  end

  `GDB_ASSERT(StartWhenIdle, start_i |-> idle, clk_i, rst_ni)
  `GDB_ASSERT(CommandInRange, start_i |-> cov_cmd_ok(cmd_i), clk_i, rst_ni)
  `GDB_ASSERT(BusyAfterStart, start_i |=> stat_o.busy, clk_i, rst_ni)
  `GDB_ASSERT(BusyEndsWithDone, $fell(stat_o.busy) |-> done_o, clk_i, rst_ni)
  `GDB_ASSERT(DoneWhenIdle, done_o |-> !stat_o.busy && $past(wr_o.valid && wr_done_i), clk_i,
              rst_ni)
  `GDB_ASSERT(WriteWhileBusy, wr_o.valid |-> stat_o.busy, clk_i, rst_ni)
  `GDB_ASSERT(ResponseOnRequest, wr_done_i |-> wr_o.valid, clk_i, rst_ni)
  `GDB_ASSERT(RequestHeld, wr_o.valid && !wr_done_i |=> wr_o.valid, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(RequestStable, wr_o.valid, wr_done_i, wr_o, clk_i, rst_ni)
  `GDB_ASSERT(WriteAfterDrain, $rose(wr_o.valid) |-> !pipe_busy, clk_i, rst_ni)
  `GDB_ASSERT(CaptureAfterRun, named |-> !seq_busy, clk_i, rst_ni)
  `GDB_ASSERT(RunWithinEntries, mul_valid |-> run_length_q < entries_q, clk_i, rst_ni)
  `GDB_ASSERT(RunOfEntries, $fell(mul_valid) |-> run_length_q == entries_q, clk_i, rst_ni)
  `GDB_ASSERT(EntryInRequest, entry_valid_o |-> wr_o.valid, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(EntryStable, entry_valid_o, entry_ready_i, entry_o, clk_i, rst_ni)
  `GDB_ASSERT(EntriesOfSlots, entries_q == cov_pairs(slots_q), clk_i, rst_ni)
  `GDB_ASSERT(EntriesPerRequest, entry_move |-> sent_q < wr_o.entries, clk_i, rst_ni)
  `GDB_ASSERT(EntriesBeforeDone, wr_done_i |-> sent_q == wr_o.entries && !entry_valid_o, clk_i,
              rst_ni)
  `GDB_ASSERT(EntryZeroWhenEmpty, entry_valid_o && wr_o.header.samples == '0 |-> entry_o == '0,
              clk_i, rst_ni)
  `GDB_ASSERT(SamplesWithinWindow, samples_q <= sample_limit || idle, clk_i, rst_ni)
  `GDB_ASSERT(OneStatePerCycle, $onehot({idle, armed, open, drain, write}), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(RequestKnown, wr_o.valid, clk_i, rst_ni)
  `GDB_ASSERT(HeaderKnown, wr_o.valid |-> !$isunknown(wr_o), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(EntryValidKnown, entry_valid_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(StatusKnown, stat_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)

endmodule
