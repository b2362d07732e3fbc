// -----------------------------------------------------------------------------
// gdb_mon.sv : monitor beams, window and result block
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_mon
  import gdb_pkg::*;
  import gdb_mon_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  logic                          start_i,
    input  gdb_mon_cmd_t                  cmd_i,
    input  logic                          beat_valid_i,
    // The start flag, swap fields, bins and gains are not monitored
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_beat_t                     beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          wr_req_o,
    output logic           [AxiAddrW-1:0] wr_addr_o,
    output gdb_mon_block_t                block_o,
    input  logic                          wr_done_i,
    input  logic                          wr_err_i,
    output gdb_mon_stat_t                 stat_o,
    output logic                          done_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned LastStep = StepsPerFrame - 1;
  localparam int unsigned StepBits = $clog2(StepsPerFrame);

  gdb_mon_state_e state_d, state_q;
  logic idle, armed, open, drain, write;

  assign idle  = state_q == MonIdle;
  assign armed = state_q == MonArmed;
  assign open  = state_q == MonOpen;
  assign drain = state_q == MonDrain;
  assign write = state_q == MonWrite;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic [SubW-1:0] sub_q;
  logic [MonFramesW-1:0] frames_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [BeatW-1:0] first_beat_q, second_beat_q;
  logic odd_q;
  logic enable_q;
  logic accept;

  assign accept = idle && start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_q         <= '0;
      frames_q      <= '0;
      addr_q        <= '0;
      first_beat_q  <= '0;
      second_beat_q <= '0;
      odd_q         <= 1'b0;
    end else if (accept) begin
      sub_q         <= cmd_i.sub;
      frames_q      <= cmd_i.frames;
      addr_q        <= cmd_i.addr;
      first_beat_q  <= BeatW'(cmd_i.first_slot >> 1);
      second_beat_q <= BeatW'(cmd_i.first_slot >> 1) + 1'b1;
      odd_q         <= cmd_i.first_slot[0];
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
  logic last_bank_d, last_bank_q;
  logic first_step_d, first_step_q;
  logic [CascFrameW-1:0] offset;
  logic in_frames, last_frame;
  logic open_now, take, outside;
  logic hit_first, hit_second;
  logic [1:0] hit;

  assign offset     = beat_i.tag.frame - f0_q;
  assign in_frames  = offset < frames_q;
  assign last_frame = offset == frames_q - 1'b1;

  assign open_now   = armed && beat_valid_i && beat_i.tag.step == '0 && beat_i.tag.beat == '0;
  assign take       = beat_valid_i && (open_now || (open && in_frames));
  assign outside    = beat_valid_i && open && !in_frames;
  assign hit_first  = take && beat_i.tag.beat == first_beat_q;
  assign hit_second = take && beat_i.tag.beat == second_beat_q;
  assign hit        = {hit_second, hit_first};

  // ---------------------------------------------------------------------------
  // Map check, bank and degraded flags
  // ---------------------------------------------------------------------------
  logic have_d, have_q;
  logic [CascFrameW-1:0] hold_frame_q;
  logic [StepW-1:0] hold_step_q;
  logic check_d, check_q;
  logic matched, new_step;
  logic win_bank, prev_bank;
  logic check_now, check;
  logic [NumPipes-1:0] slot_bad, slot_mask;
  logic map_bad;

  assign matched = have_q && hold_frame_q == beat_i.tag.frame && hold_step_q == beat_i.tag.step;
  assign new_step = hit_first || (hit_second && !matched);

  assign win_bank = open_now ? beat_i.tag.bank : open_bank_q;
  assign prev_bank = open_now ? beat_i.tag.bank : last_bank_q;
  assign check_now = open_now || first_step_q || beat_i.tag.bank != prev_bank;
  assign check = new_step ? check_now : check_q;

  // Pipe 0 holds the even slot of a beat
  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      slot_bad[p] = !beat_i.map[p].valid || beat_i.map[p].user_sub != sub_q;
    end
    unique case (hit)
      2'b01:   slot_mask = odd_q ? 2'b10 : 2'b11;
      2'b10:   slot_mask = odd_q ? 2'b11 : 2'b01;
      default: slot_mask = 2'b00;
    endcase
  end

  assign map_bad = check && |(slot_bad & slot_mask);

  // ---------------------------------------------------------------------------
  // Sample capture
  // ---------------------------------------------------------------------------
  gdb_cplx24_t sum_q, ew_q, ns_q;
  logic sample_done, sample_q;

  assign sample_done = hit_second && matched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_frame_q <= '0;
      hold_step_q  <= '0;
    end else if (hit_first) begin
      hold_frame_q <= beat_i.tag.frame;
      hold_step_q  <= beat_i.tag.step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_first) begin
      sum_q <= odd_q ? beat_i.data[1] : beat_i.data[0];
      if (!odd_q) ew_q <= beat_i.data[1];
    end
    if (hit_second) begin
      if (odd_q) begin
        ew_q <= beat_i.data[0];
        ns_q <= beat_i.data[1];
      end else begin
        ns_q <= beat_i.data[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
    end else begin
      sample_q <= sample_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic [CountW-1:0] samples_d, samples_q;
  logic [CountW-1:0] degraded_d, degraded_q;
  logic [CountW-1:0] sample_limit;
  logic bank_changed_d, bank_changed_q;
  logic mismatch_d, mismatch_q;
  logic aborted_d, aborted_q;
  logic close_last, close_full, close_now;
  logic abort;
  logic mac_busy;
  gdb_status_e result;
  gdb_status_e status_d, status_q;
  logic done_d, done_q;

  // A frame preset can bring frame numbers of the window back, so the sample
  // count also closes the window. Otherwise the sums could outgrow 72 bits.
  assign sample_limit = CountW'({frames_q, StepBits'(0)});

  assign close_last = hit_second && beat_i.tag.step == StepW'(LastStep) && last_frame;
  assign close_full = sample_done && samples_q + 1'b1 == sample_limit;
  assign close_now = outside || close_last || close_full;
  assign abort = enable_q && !enable_i && (armed || open) && !close_now;

  assign result = aborted_q ? StAborted : mismatch_q ? StMapMismatch : StOk;

  always_comb begin
    state_d        = state_q;
    f0_d           = f0_q;
    open_bank_d    = open_bank_q;
    last_bank_d    = last_bank_q;
    first_step_d   = first_step_q;
    have_d         = have_q;
    check_d        = check_q;
    samples_d      = samples_q;
    degraded_d     = degraded_q;
    bank_changed_d = bank_changed_q;
    mismatch_d     = mismatch_q;
    aborted_d      = aborted_q;
    status_d       = status_q;
    done_d         = 1'b0;

    // New window
    if (accept) begin
      state_d        = MonArmed;
      f0_d           = '0;
      open_bank_d    = 1'b0;
      last_bank_d    = 1'b0;
      first_step_d   = 1'b1;
      have_d         = 1'b0;
      check_d        = 1'b0;
      samples_d      = '0;
      degraded_d     = '0;
      bank_changed_d = 1'b0;
      mismatch_d     = 1'b0;
      aborted_d      = 1'b0;
    end

    // Opening beat
    if (open_now) begin
      state_d     = MonOpen;
      f0_d        = beat_i.tag.frame;
      open_bank_d = beat_i.tag.bank;
      last_bank_d = beat_i.tag.bank;
    end

    // Monitored beats
    if (new_step) begin
      last_bank_d  = beat_i.tag.bank;
      first_step_d = 1'b0;
    end
    if (hit_first) begin
      have_d  = 1'b1;
      check_d = check_now;
    end
    if (hit_second) have_d = 1'b0;
    if ((hit_first || hit_second) && beat_i.tag.degraded) degraded_d = degraded_q + 1'b1;
    if ((hit_first || hit_second) && beat_i.tag.bank != win_bank) bank_changed_d = 1'b1;
    if (map_bad) mismatch_d = 1'b1;
    if (sample_done) samples_d = samples_q + 1'b1;

    // Window end
    if (close_now) state_d = MonDrain;
    if (abort) begin
      state_d   = MonDrain;
      aborted_d = 1'b1;
    end
    if (drain && !mac_busy && !sample_q) state_d = MonWrite;

    // Write response
    if (write && wr_done_i) begin
      state_d  = MonIdle;
      status_d = wr_err_i ? StBusError : result;
      done_d   = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= MonIdle;
      f0_q           <= '0;
      open_bank_q    <= 1'b0;
      last_bank_q    <= 1'b0;
      first_step_q   <= 1'b0;
      have_q         <= 1'b0;
      check_q        <= 1'b0;
      samples_q      <= '0;
      degraded_q     <= '0;
      bank_changed_q <= 1'b0;
      mismatch_q     <= 1'b0;
      aborted_q      <= 1'b0;
      status_q       <= StPending;
      done_q         <= 1'b0;
    end else begin
      state_q        <= state_d;
      f0_q           <= f0_d;
      open_bank_q    <= open_bank_d;
      last_bank_q    <= last_bank_d;
      first_step_q   <= first_step_d;
      have_q         <= have_d;
      check_q        <= check_d;
      samples_q      <= samples_d;
      degraded_q     <= degraded_d;
      bank_changed_q <= bank_changed_d;
      mismatch_q     <= mismatch_d;
      aborted_q      <= aborted_d;
      status_q       <= status_d;
      done_q         <= done_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Products and sums
  // ---------------------------------------------------------------------------
  gdb_mon_sums_t sums;

  gdb_mon_mac u_mac (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (accept),
      .sample_i(sample_q),
      .sum_i   (sum_q),
      .ew_i    (ew_q),
      .ns_i    (ns_q),
      .busy_o  (mac_busy),
      .sums_o  (sums)
  );

  // ---------------------------------------------------------------------------
  // Result block and status
  // ---------------------------------------------------------------------------
  always_comb begin
    block_o              = '0;
    block_o.status       = result;
    block_o.bank_changed = bank_changed_q;
    block_o.first_frame  = f0_q;
    block_o.samples      = samples_q;
    block_o.degraded     = degraded_q;
    block_o.power        = 128'(unsigned'(sums.power));
    block_o.ew_re        = 128'(sums.ew_re);
    block_o.ew_im        = 128'(sums.ew_im);
    block_o.ns_re        = 128'(sums.ns_re);
    block_o.ns_im        = 128'(sums.ns_im);
  end

  assign wr_req_o      = write;
  assign wr_addr_o     = addr_q;
  assign stat_o.busy   = !idle;
  assign stat_o.status = status_q;
  assign done_o        = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(StartWhenIdle, start_i |-> idle, clk_i, rst_ni)
  `GDB_ASSERT(BusyAfterStart, start_i |=> stat_o.busy, clk_i, rst_ni)
  `GDB_ASSERT(BusyEndsWithDone, $fell(stat_o.busy) |-> done_o, clk_i, rst_ni)
  `GDB_ASSERT(DoneWhenIdle, done_o |-> !stat_o.busy && $past(wr_req_o && wr_done_i), clk_i, rst_ni)
  `GDB_ASSERT(WriteWhileBusy, wr_req_o |-> stat_o.busy, clk_i, rst_ni)
  `GDB_ASSERT(ResponseOnRequest, wr_done_i |-> wr_req_o, clk_i, rst_ni)
  `GDB_ASSERT(RequestHeld, wr_req_o && !wr_done_i |=> wr_req_o, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(BlockStable, wr_req_o, wr_done_i, {block_o, wr_addr_o}, clk_i,
                                 rst_ni)
  `GDB_ASSERT(WriteAfterDrain, $rose(wr_req_o) |-> !mac_busy && !sample_q, clk_i, rst_ni)
  `GDB_ASSERT(CaptureWhileMacIdle, hit_first || hit_second |-> !mac_busy && !sample_q, clk_i,
              rst_ni)
  `GDB_ASSERT(SamplesWithinWindow, samples_q <= sample_limit || idle, clk_i, rst_ni)
  `GDB_ASSERT(OneStatePerCycle, $onehot({idle, armed, open, drain, write}), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(RequestKnown, wr_req_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `GDB_ASSERT(BlockKnown, wr_req_o |-> !$isunknown(block_o), clk_i, rst_ni)

endmodule
