// -----------------------------------------------------------------------------
// gdb_tests_commit.svh : commit scheduler tests of the top testbench
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Registers and codes
  // ---------------------------------------------------------------------------
  localparam int unsigned RegFramePreset = 'h02C;
  localparam int unsigned RegCommitFrame = 'h034;

  localparam int unsigned StatusCommitPending = 3;

  localparam int unsigned CtrlEnable = 1;
  localparam int unsigned CtrlPresetArm = 2;

  localparam int FaultTag = 0;
  localparam int FaultOverflow = 1;
  localparam int FaultShort = 2;

  localparam int CommitHop = StepCycles / 32;
  localparam int CommitMaps = 64;
  localparam int AllUpstream = 'h7F;

  // Cycles into a step at which a commit is written to the ring
  localparam int CommitOffset = StepCycles * 15 / 64;

  // The beamformer starts a step at most this many cycles before the step's
  // first beat leaves the cascade output at its nominal time.
  localparam int BfmLead = 64;

  // ---------------------------------------------------------------------------
  // Upstream lead of single steps
  // ---------------------------------------------------------------------------
  int up_lead[longint];

  function automatic int up_skew_step(input longint m);
    return up_lead.exists(m) ? -up_lead[m] : 0;
  endfunction

  // Beats sent of upstream steps cut short
  int up_cut[longint];

  function automatic bit up_step_ends(input longint m, input int beat);
    return beat == NumBeats - 1 || (up_cut.exists(m) && beat == up_cut[m] - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Ring execution windows at the memory port
  // ---------------------------------------------------------------------------
  // A descriptor executes after the last R beat of its fetch and before the
  // AW of its status write-back.
  longint ring_fetch_cycle = 0;
  longint exec_lo[$];
  longint exec_hi[$];

  always @(posedge clk) begin
    if (rst_n && u_tile.axi_rvalid && u_tile.axi_rready && u_tile.axi_rid == '0 && u_tile.axi_rlast) begin
      ring_fetch_cycle <= cycle;
    end
    if (rst_n && u_tile.axi_awvalid && u_tile.axi_awready && u_tile.axi_awid == '0) begin
      exec_lo.push_back(ring_fetch_cycle);
      exec_hi.push_back(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks seen at the cascade output
  // ---------------------------------------------------------------------------
  // Bit b of an entry is set when a beat of that frame and step carried bank b
  int casc_banks[int];
  int casc_first_bank[int];

  function automatic int step_key(input int unsigned frame, input int unsigned step);
    return int'((frame & 'hFFFF) * 256 + (step & 'hFF));
  endfunction

  always @(posedge clk) begin
    if (rst_n && casc_out_tvalid && casc_out_tready) begin
      gdb_ctag_t tag;
      int key;
      tag = casc_out_tuser;
      key = step_key(32'(tag.frame), 32'(tag.step));
      if (!casc_banks.exists(key)) casc_banks[key] = 0;
      casc_banks[key] = casc_banks[key] | (1 << tag.bank);
      if (tag.beat == '0) casc_first_bank[key] = int'(tag.bank);
    end
  end

  // Every beat of frame f carried bank b, and step 0 of frame f + 1 starts
  // with bank b_next
  task automatic expect_casc_banks(input int unsigned f, input int b, input int b_next);
    int bad = 0;
    for (int s = 0; s < StepsPerFrame; s++) begin
      int key = step_key(f, s);
      if (!casc_banks.exists(key)) begin
        fail($sformatf("no cascade beat of frame %0d step %0d seen", f, s));
        return;
      end
      if (casc_banks[key] != (1 << b)) bad++;
    end
    if (bad != 0) fail($sformatf("%0d steps of frame %0d carry a bank other than %0d", bad, f, b));
    if (!casc_first_bank.exists(step_key(f + 1, 0))) begin
      fail($sformatf("no first beat of frame %0d seen", f + 1));
    end else if (casc_first_bank[step_key(f+1, 0)] != b_next) begin
      fail($sformatf("first beat of frame %0d carries bank %0d, expected %0d", f + 1,
                     casc_first_bank[step_key(f+1, 0)], b_next));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Step timing
  // ---------------------------------------------------------------------------
  // Nominal cycle of the first beat of step m at this tile's cascade output
  function automatic longint step_out(input longint m);
    return step_last_cycle[6'(m % 64)] + longint'(LatStepOut) + longint'(position * hop);
  endfunction

  // Holds the chip's model after step m, then waits for the cycle offset
  // cycles after the nominal output of step m
  task automatic at_step(input longint m, input int offset);
    while (tb_steps_done() <= m) @(posedge clk);
    if (tb_dut_hold(m + 1) == 0) fail($sformatf("model already past step %0d", m + 1));
    while (cycle < step_out(m) + longint'(offset)) @(posedge clk);
  endtask

  function automatic int frame_of(input longint m);
    return tb_step_frame(m);
  endfunction

  // ---------------------------------------------------------------------------
  // Setup and run
  // ---------------------------------------------------------------------------
  task automatic commit_setup(input int pos, input int len, input bit both_banks = 1'b1);
    position = pos;
    chain_length = len;
    hop = CommitHop;
    is_tail = (pos == len - 1);
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, CommitMaps);
    if (both_banks) begin
      setup_weights(1, 1, 0);
      setup_maps(1, CommitMaps);
    end
    reg_wr(RegIrqEnable, 32'h7FF);
  endtask

  // Enables the datapath with PRESET_ARM, so the first frame is numbered
  // first_frame, and starts the lanes unless hold_lanes is set
  task automatic commit_enable(input longint steps, input int unsigned first_frame,
                               input bit preset = 1'b1, input bit hold_lanes = 1'b0);
    if (preset) drv_wr(RegFramePreset, first_frame);
    drv_wr(RegCtrl, preset ? (CtrlEnable | CtrlPresetArm) : CtrlEnable);
    drv_wait_status(StatusEnabled, 1'b1, 100_000);
    dp_enabled = 1'b1;
    if (!hold_lanes) commit_lanes(steps, first_frame);
  endtask

  task automatic commit_lanes(input longint steps, input int unsigned first_frame);
    tb_acq_arm(first_frame, 'hFFFF);
    u_lanes.lanes_start('hFFFF, SamplesPerStep * steps - 1);
  endtask

  // ---------------------------------------------------------------------------
  // Commit through the ring
  // ---------------------------------------------------------------------------
  // Runs one commit descriptor and returns its status and execution window
  task automatic ring_commit(input int bank, input int unsigned frame, output int unsigned status,
                             output longint lo, output longint hi);
    int unsigned addr = RingBase + 32 * ring_prod;
    int unsigned cons;
    longint t0 = cycle;
    u_tile.u_mem.write32(addr, OpCommit);
    u_tile.u_mem.write32(addr + 4, bank);
    u_tile.u_mem.write32(addr + 8, frame);
    for (int w = 3; w < 8; w++) u_tile.u_mem.write32(addr + 4 * w, 0);
    ring_prod = (ring_prod + 1) % RingEntries;
    exec_lo.delete();
    exec_hi.delete();
    drv_wr(RegRingProd, ring_prod);
    forever begin
      srv_read(RegRingCons, cons);
      if (cons[15:0] == ring_prod[15:0]) break;
      if (cycle - t0 > 50_000) begin
        fail("commit descriptor not consumed");
        break;
      end
      repeat (20) @(posedge clk);
    end
    status = u_tile.u_mem.read32(addr + 28);
    lo = exec_lo.size() > 0 ? exec_lo[0] : 0;
    hi = exec_hi.size() > 0 ? exec_hi[0] : 0;
    if (exec_hi.size() != 1) fail($sformatf("%0d status writes seen for one commit", exec_hi.size()));
  endtask

  // Commit executed during step m at this tile. The execution window seen
  // at the memory port must lie inside step m, or, with at_edge set, may
  // straddle the start of step m + 1. At the straddle both outcomes are
  // legal: the model then takes the position the chip's status implies, and
  // checks that this position gives that status. Returns the chip's status.
  task automatic commit_exec(input int bank, input int unsigned frame, input longint m,
                             input int offset, input bit at_edge = 1'b0, output int st_chip);
    int unsigned status;
    longint lo, hi, t_next;
    int pos_frame, pos_step, st_model;
    longint pos;
    at_step(m, offset);
    ring_commit(bank, frame, status, lo, hi);
    st_chip = int'(status[7:0]);
    while (tb_steps_done() <= m + (at_edge ? 2 : 1)) @(posedge clk);
    t_next = step_out(m + 1);
    $display("[%0d] commit bank %0d frame %0d executed in [%0d, %0d], step %0d out at %0d, step %0d at %0d: status %h",
             cycle, bank, frame, lo, hi, m, step_out(m), m + 1, t_next, status);
    if (lo >= step_out(m) && hi < t_next - BfmLead) begin
      pos = m;
    end else if (at_edge && lo >= step_out(m) - BfmLead && hi < step_out(m + 2) - BfmLead) begin
      if (hi < t_next - BfmLead) pos = m;
      else if (lo >= t_next) pos = m + 1;
      else pos = (st_chip == StLate) ? m + 1 : m;
    end else begin
      fail($sformatf("commit executed in [%0d, %0d], outside step %0d", lo, hi, m));
      pos = m;
    end
    pos_step = int'(pos % StepsPerFrame);
    pos_frame = frame_of(m) + ((pos != m && pos_step == 0) ? 1 : 0);
    st_model = tb_model_commit(bank, int'(frame), 1, pos_frame, pos_step);
    if (st_model != st_chip) begin
      fail($sformatf("commit bank %0d frame %0d at frame %0d step %0d: status %h, model %h", bank,
                     frame, pos_frame, pos_step, st_chip, st_model));
    end
    if (!at_edge) expect_commit_regs("after the commit");
    tb_dut_release();
  endtask

  // Commit executed while enabled and before the first step of the acquisition
  task automatic commit_unstarted(input int bank, input int unsigned frame);
    int unsigned status;
    longint lo, hi;
    int st_model;
    ring_commit(bank, frame, status, lo, hi);
    st_model = tb_model_commit(bank, int'(frame), 0, 0, 0);
    if (st_model != int'(status[7:0])) begin
      fail($sformatf("commit bank %0d frame %0d before the first step: status %h, model %h", bank,
                     frame, status, st_model));
    end
  endtask

  // Runs the descriptors pushed since at_step, then lets the model go on
  task automatic cmds_run(input string what);
    srv_cmd_run(200_000);
    expect_commit_regs(what);
    tb_dut_release();
  endtask

  // COMMIT_STATUS, COMMIT_FRAME, ACTIVE_BANK, COMMIT_PENDING and the commit
  // interrupts against the model
  task automatic expect_commit_regs(input string what);
    int unsigned value;
    int model_status = tb_model_commit_status();
    int active = tb_model_active_bank();
    int unsigned mask = model_status[8] ? 32'h7FF : 32'h5FF;
    srv_read(RegCommitStatus, value);
    if ((value & mask) != (model_status & mask)) begin
      fail($sformatf("%s: COMMIT_STATUS %h, model %h", what, value, model_status));
    end
    srv_read(RegCommitFrame, value);
    if (model_status != 0 && value != tb_model_commit_frame()) begin
      fail($sformatf("%s: COMMIT_FRAME %0d, model %0d", what, value, tb_model_commit_frame()));
    end
    srv_read(RegStatus, value);
    if (value[StatusActiveBank] != active[0] ||
        value[StatusCommitPending] != model_status[8]) begin
      fail($sformatf("%s: STATUS %h, model active bank %0d, pending %0d", what, value,
                     tb_model_active_bank(), model_status[8]));
    end
    srv_read(RegIrqStatus, value);
    if ((value & 32'hC) != (tb_model_irq() & 32'hC)) begin
      fail($sformatf("%s: IRQ_STATUS %h, model commit bits %h", what, value, tb_model_irq()));
    end
  endtask

  task automatic wload_few(input int bank);
    cmd_push(OpWload, bank, 0, 4, WgtAddr[bank], 0, 0, TblWgtA + bank);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // On time at position pos of 7: the chain swaps at frame 42
  task automatic test_sched_ontime(input int pos);
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    commit_setup(pos, MaxTiles);
    commit_enable(steps, frame - 1);
    if (pos > 0 && tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    commit_exec(1, frame, 100, CommitOffset, 1'b0, st);
    if (st != StOk) fail($sformatf("on-time commit answered %h", st));
    finish_run(steps);
    if (!is_tail) expect_casc_banks(frame - 1, 0, 1);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // Late at the head: the commit executes during step 253 of frame 41
  task automatic test_sched_late();
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    commit_setup(0, MaxTiles);
    commit_enable(steps, frame - 1);
    commit_exec(1, frame, 253, CommitOffset, 1'b0, st);
    if (st != StLate) fail($sformatf("late commit answered %h", st));
    finish_run(steps);
    expect_casc_banks(frame - 1, 0, 0);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // One upstream beat with a wrong frame tag in beat 0 of step 252
  task automatic test_sched_tagerr(input int pos);
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    commit_setup(pos, MaxTiles);
    commit_enable(steps, frame - 1);
    tb_up_fault(252, 0, FaultTag, 1);
    if (tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    commit_exec(1, frame, 100, CommitOffset, 1'b0, st);
    finish_run(steps);
    if (!is_tail) expect_casc_banks(frame - 1, 0, 1);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // The chip (position 3) armed and the chain silent: cancelled at frame 42
  task automatic test_sched_unannounced();
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    commit_setup(3, MaxTiles);
    commit_enable(steps, frame - 1);
    commit_exec(1, frame, 100, CommitOffset, 1'b0, st);
    finish_run(steps);
    expect_casc_banks(frame - 1, 0, 0);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // The chain swaps at frame 42 without the tail (position 6); the tail
  // misses, is degraded, and agrees again when the chain returns to bank 0
  // at frame 43
  task automatic test_sched_missed();
    int unsigned frame = 42;
    longint steps = 2 * StepsPerFrame + 8;
    commit_setup(6, MaxTiles);
    commit_enable(steps, frame - 1);
    if (tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    while (tb_steps_done() < StepsPerFrame + 20) @(posedge clk);
    if (tb_up_commit(0, int'(frame + 1), AllUpstream) != StOk) fail("upstream refused the return");
    at_step(StepsPerFrame + 40, CommitOffset);
    expect_commit_regs("degraded");
    if (tb_model_degraded() != 1) fail("model not degraded after the missed announcement");
    tb_dut_release();
    finish_run(steps);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // Disable, preset and a past frame each end a commit; the next one works
  task automatic test_sched_stranded();
    int st;
    int unsigned first;
    commit_setup(0, MaxTiles);
    // disable while pending
    commit_enable(20, 100);
    commit_exec(1, 102, 5, CommitOffset, 1'b0, st);
    finish_run(20);
    expect_commit_regs("disabled while pending");
    // preset while pending: the acquisition's first strobe takes the preset
    commit_enable(20, 0, 1'b0, 1'b1);
    commit_unstarted(1, 501);
    drv_wr(RegFramePreset, 500);
    drv_wr(RegCtrl, CtrlEnable | CtrlPresetArm);
    expect_commit_regs("armed before the preset");
    commit_lanes(20, 500);
    at_step(2, CommitOffset);
    expect_commit_regs("preset while pending");
    tb_dut_release();
    // frames already past
    commit_exec(1, 500, 5, CommitOffset, 1'b0, st);
    commit_exec(1, 499, 8, CommitOffset, 1'b0, st);
    finish_run(20);
    // armed for frame 500 when the first decision point is frame 501
    first = tb_model_next_frame();
    commit_enable(StepsPerFrame + 8, first, 1'b0, 1'b1);
    commit_unstarted(1, first - 1);
    commit_lanes(StepsPerFrame + 8, first);
    at_step(1, CommitOffset);
    expect_commit_regs("decision point past the frame");
    tb_dut_release();
    // the next commit works
    commit_exec(1, first + 1, 100, CommitOffset, 1'b0, st);
    if (st != StOk) fail($sformatf("commit after the cancels answered %h", st));
    finish_run(StepsPerFrame + 8);
    expect_casc_banks(first, 0, 1);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // Sealed banks: BANK_BUSY until COMMIT_DONE, then accepted
  task automatic test_sched_busy();
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 12;
    commit_setup(0, MaxTiles);
    commit_enable(steps, frame - 1);
    commit_exec(1, frame, 100, CommitOffset, 1'b0, st);
    // armed: bank 1 sealed
    at_step(110, CommitOffset);
    wload_few(1);
    map_slot(1, 7, 3, 2047, 1000);
    cmd_push(OpCommit, 1, frame, 0, 0, 0, 0);
    cmds_run("armed");
    // swapped, not complete: bank 0 sealed, bank 1 active
    at_step(StepsPerFrame, 200);
    wload_few(0);
    map_slot(0, 7, 3, 2047, 1000);
    wload_few(1);
    cmds_run("swapped");
    // complete
    at_step(StepsPerFrame + 4, CommitOffset);
    wload_few(0);
    map_slot(0, 7, 3, 2047, 1000);
    cmds_run("complete");
    finish_run(steps);
    expect_casc_banks(frame - 1, 0, 1);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // The driver's sequence on the tail while traffic runs
  task automatic test_sched_driver();
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    commit_setup(6, MaxTiles, 1'b0);
    commit_enable(steps, frame - 1);
    while (tb_steps_done() < 2) @(posedge clk);
    setup_weights(1, 1, 0);
    setup_maps(1, CommitMaps);
    if (tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    commit_exec(1, frame, 120, CommitOffset, 1'b0, st);
    if (st != StOk) fail($sformatf("commit after the loads answered %h", st));
    finish_run(steps);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // Commits at the last cycles before the limit. The command engine's
  // execution cycle is only known to lie between the descriptor fetch and
  // the status write, and the beamformer's step start to within BfmLead
  // cycles of the nominal output, so each attempt is aimed at an offset
  // from the nominal start of the limiting step: on time before the
  // uncertain span, late after it, either inside it. Ordered by where they
  // executed, the outcomes may change once only, from on time to late.
  task automatic test_sched_edge(input int pos);
    int unsigned frame = 42;
    longint steps;
    int offsets[3] = '{-24, -6, 2};
    int results[3];
    longint where[3];
    int attempts = (pos == 0) ? 3 : 1;
    int bank = 1;
    int latency;
    int st;
    commit_setup(pos, MaxTiles);
    u_tile.u_mem.set_backpressure(100);
    steps = longint'(attempts) * StepsPerFrame + 8;
    watchdog = 3_500_000;
    commit_enable(steps, frame - 1);
    if (pos > 0 && tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    // execution latency of the ring with an idle memory
    begin
      int unsigned status;
      longint lo, hi, t0;
      at_step(3, CommitOffset);
      t0 = cycle;
      ring_commit(0, frame, status, lo, hi);
      latency = int'(hi - t0);
      if (status[7:0] != 'h09) fail($sformatf("commit to the active bank answered %h", status));
      void'(tb_model_commit(0, int'(frame), 1, frame_of(3), 3));
      tb_dut_release();
      $display("ring latency to the status write: %0d cycles", latency);
    end
    for (int a = 0; a < attempts; a++) begin
      longint limit_step = longint'(a) * StepsPerFrame + ((pos == 0) ? 252 : StepsPerFrame);
      commit_exec(bank, frame + a, limit_step - 1,
                  StepCycles - latency + offsets[(pos == 0) ? a : 1], 1'b1, st);
      results[a] = st;
      where[a] = exec_hi[0] - step_out(limit_step);
      $display("attempt %0d executed up to %0d cycles from the nominal output of step %0d: status %h",
               a, where[a], limit_step, st);
      if (st != StOk && st != StLate) fail($sformatf("edge commit answered %h", st));
      if (st == StOk) bank = 1 - bank;
    end
    for (int a = 0; a < attempts; a++) begin
      for (int b = 0; b < attempts; b++) begin
        if (where[a] < where[b] && results[a] == StLate && results[b] == StOk) begin
          fail($sformatf("attempt %0d on time after attempt %0d was late", b, a));
        end
      end
    end
    finish_run(steps);
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // Upstream steps with a wrong frame tag and beyond the skew FIFO, before
  // and during the announcement; the chip (position 3) still swaps
  task automatic test_sched_casc();
    int unsigned frame = 42;
    int st;
    longint steps = StepsPerFrame + 8;
    bit [NumCounters-1:0] skip = '0;
    commit_setup(3, MaxTiles);
    commit_enable(steps, frame - 1);
    tb_up_fault(10, -1, FaultTag, 1);
    tb_up_fault(253, -1, FaultTag, 1);
    tb_up_fault(20, 80, FaultOverflow, 0);
    tb_up_fault(254, 80, FaultOverflow, 0);
    up_lead[20] = 400;
    up_lead[254] = 400;
    if (tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    commit_exec(1, frame, 100, CommitOffset, 1'b0, st);
    finish_run(steps);
    expect_casc_banks(frame - 1, 0, 1);
    expect_commit_regs("after the run");
    // A step of another frame leaves every local beat alone, and whether
    // each one first waits out the 79-cycle limit depends on the arrival
    // order, so the local-alone count is not compared.
    skip[CntCscAlone] = 1'b1;
    check_counters(skip);
  endtask

  task automatic run_commit_test(input string name, output bit found);
    watchdog = 2_000_000;
    found = 1'b1;
    case (name)
      "sched-head": `GDB_TB_TEST(test_sched_ontime(0))
      "sched-mid": `GDB_TB_TEST(test_sched_ontime(3))
      "sched-tail": `GDB_TB_TEST(test_sched_ontime(6))
      "sched-late": `GDB_TB_TEST(test_sched_late())
      "sched-tagerr-mid": `GDB_TB_TEST(test_sched_tagerr(3))
      "sched-tagerr-tail": `GDB_TB_TEST(test_sched_tagerr(6))
      "sched-unannounced": `GDB_TB_TEST(test_sched_unannounced())
      "sched-missed": `GDB_TB_TEST(test_sched_missed())
      "sched-stranded": `GDB_TB_TEST(test_sched_stranded())
      "sched-busy": `GDB_TB_TEST(test_sched_busy())
      "sched-driver": `GDB_TB_TEST(test_sched_driver())
      "sched-edge-head": `GDB_TB_TEST(test_sched_edge(0))
      "sched-edge-mid": `GDB_TB_TEST(test_sched_edge(3))
      "sched-edge-tail": `GDB_TB_TEST(test_sched_edge(6))
      "sched-casc": `GDB_TB_TEST(test_sched_casc())
      default: found = 1'b0;
    endcase
  endtask
