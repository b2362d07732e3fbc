// -----------------------------------------------------------------------------
// gdb_tests_cov.svh : covariance estimation tests
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // DPI of the covariance glue
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tbc_init();
  import "DPI-C" function void tbc_hold(input int on);
  import "DPI-C" function longint tbc_release(input int frame, input int step, input int beat);
  import "DPI-C" function void tbc_flush();
  import "DPI-C" function longint tbc_beats_seen();
  import "DPI-C" function int tbc_check(input int w0, input int w1, input int w2, input int w3,
                                        input int w4, input int w5, input int w6,
                                        input int busy);
  import "DPI-C" function void tbc_arm(input int first_slot, input int slots, input int frames);
  import "DPI-C" function void tbc_disable();
  import "DPI-C" function int tbc_state();
  import "DPI-C" function int tbc_status();
  import "DPI-C" function int tbc_samples();
  import "DPI-C" function int tbc_block_len();
  import "DPI-C" function int tbc_byte(input int idx);
  import "DPI-C" function int tbc_bursts(input int addr);
  import "DPI-C" function int tbc_burst_addr(input int n);
  import "DPI-C" function int tbc_burst_beats(input int n);
  import "DPI-C" function longint tbc_re(input int k);

  // ---------------------------------------------------------------------------
  // Registers, bits and addresses
  // ---------------------------------------------------------------------------
  localparam int unsigned RegCovStatus = 'h078;
  localparam int unsigned CovBusyBit = 8;
  localparam int unsigned IrqCovDone = 13;
  localparam int unsigned CovResultAddr = 32'h0068_0000;
  localparam int unsigned CovSub = 21;
  localparam int CovModelDone = 3;

  // ---------------------------------------------------------------------------
  // State of these tests
  // ---------------------------------------------------------------------------
  int cov_frame = 0;
  int cov_slots = 0;
  int cov_blocks_checked = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int cov_pairs(input int slots);
    return slots * (slots + 1) / 2;
  endfunction

  function automatic int unsigned cov_pattern(input int beat, input int word);
    return 32'hA5C3_0000 | (32'(beat) << 2) | 32'(word);
  endfunction

  // Block area filled with a pattern, so a beat never written shows
  function automatic void cov_fill(input int unsigned addr, input int slots);
    for (int j = 0; j <= cov_pairs(slots); j++) begin
      for (int w = 0; w < 4; w++) u_tile.u_mem.write32(addr + 16 * j + 4 * w, cov_pattern(j, w));
    end
  endfunction

  // Maps of count slots from first, on sub except odd_slot on odd_sub
  function automatic void cov_map_slots(input int bank, input int first, input int count,
                                        input int sub, input int odd_slot = -1,
                                        input int odd_sub = 0);
    for (int s = first; s < first + count; s++) begin
      int gain = int'($urandom_range(32767, 8192));
      if ($urandom_range(1, 0) == 1) gain = -gain;
      mon_cmd(OpMap, bank, s, (s == odd_slot) ? odd_sub : sub, s % NumTraffic, gain & 'hFFFF, 1);
    end
  endfunction

  // cov descriptor, whose status comes from the covariance model
  function automatic int cov_push(input int unsigned first_slot, input int unsigned last_slot,
                                  input int unsigned frames, input int unsigned addr,
                                  input bit busy, input int unsigned w0 = OpCov,
                                  input int unsigned w5 = 0, input int unsigned w6 = 0);
    int expected = tbc_check(int'(w0), int'(first_slot), int'(last_slot), int'(frames),
                             int'(addr), int'(w5), int'(w6), int'(busy));
    raw_push(w0, first_slot, last_slot, frames, addr, w5, w6, expected);
    return expected;
  endfunction

  // Accepted cov: the model is armed and the block area filled
  task automatic cov_start(input int first_slot, input int slots, input int frames,
                           input int unsigned addr, output int expected);
    cov_fill(addr, slots);
    expected = cov_push(first_slot, first_slot + slots - 1, frames, addr, 1'b0);
    cmd_run();
    if (expected != StOk) begin
      fail($sformatf("cov of slots %0d to %0d refused by the model with %02h", first_slot,
                     first_slot + slots - 1, expected));
      return;
    end
    tbc_arm(first_slot, slots, frames);
    cov_slots = slots;
    u_tile.u_mem.cov_log_clear();
    reg_expect(RegCovStatus, 1 << CovBusyBit, 1 << CovBusyBit, "COV_BUSY after acceptance");
    reg_expect(RegIrqStatus, 1 << IrqCovDone, 0, "COV_DONE before the window");
  endtask

  task automatic wait_cov_idle(input longint limit, input string what);
    int unsigned value;
    longint t0 = cycle;
    forever begin
      reg_rd(RegCovStatus, value);
      if (!value[CovBusyBit]) break;
      if (cycle - t0 > limit) begin
        fail($sformatf("%s: COV_BUSY still set after %0d cycles", what, limit));
        break;
      end
      repeat (200) @(posedge clk);
    end
  endtask

  // Block in memory, its bursts, COV_STATUS and COV_DONE against the model.
  // Bit n of failed marks burst n (in the model's order) answered with an
  // error, whose beats keep the fill pattern.
  task automatic cov_check_result(input int unsigned addr, input string what,
                                  input int unsigned failed = 0);
    int len, bursts, seen;
    int bad = 0;
    int bad_bursts = 0;
    if (tbc_state() != CovModelDone) begin
      fail($sformatf("%s: the model window has not ended", what));
      return;
    end
    len = tbc_block_len();
    bursts = tbc_bursts(int'(addr));

    // bursts with AWID 3, in order
    seen = u_tile.u_mem.cov_log_addr.size();
    if (seen != bursts) begin
      fail($sformatf("%s: %0d cov bursts, model %0d", what, seen, bursts));
      bad_bursts++;
    end
    for (int n = 0; n < bursts && n < seen; n++) begin
      if (u_tile.u_mem.cov_log_addr[n] != tbc_burst_addr(n) ||
          u_tile.u_mem.cov_log_beats[n] != tbc_burst_beats(n)) begin
        fail($sformatf("%s: burst %0d at %h of %0d beats, model at %h of %0d beats", what, n,
                       u_tile.u_mem.cov_log_addr[n], u_tile.u_mem.cov_log_beats[n],
                       tbc_burst_addr(n), tbc_burst_beats(n)));
        bad_bursts++;
      end
    end

    // the memory's order check saw this block's header
    if (u_tile.u_mem.cov_blocks != cov_blocks_checked + 1 || u_tile.u_mem.cov_open) begin
      fail($sformatf("%s: %0d cov headers seen by the memory, %0d expected", what,
                     u_tile.u_mem.cov_blocks, cov_blocks_checked + 1));
    end

    // every header and entry byte
    for (int j = 0; j < len / 16; j++) begin
      int n = (j == 0) ? bursts - 1 : (j - 1) / 16;
      for (int w = 0; w < 4; w++) begin
        int unsigned chip = u_tile.u_mem.read32(addr + 16 * j + 4 * w);
        int unsigned want;
        if (failed[n]) begin
          want = cov_pattern(j, w);
        end else begin
          for (int b = 0; b < 4; b++) want[8*b+:8] = 8'(tbc_byte(16 * j + 4 * w + b));
        end
        if (chip != want) begin
          if (bad < 8) begin
            fail($sformatf("%s: beat %0d word %0d is %h, expected %h%s", what, j, w, chip, want,
                           failed[n] ? " (burst answered with an error)" : ""));
          end
          bad++;
        end
      end
    end
    $display("%s: J %0d, status %02h, flags %0d, %0d samples, %0d degraded, re[0] %0d, %0d bursts",
             what, cov_slots, tbc_status(), tbc_byte(1), tbc_samples(),
             (tbc_byte(15) << 24) | (tbc_byte(14) << 16) | (tbc_byte(13) << 8) | tbc_byte(12),
             tbc_re(0), bursts);
    $display("%s: %0d words differ from the model", what, bad);
    reg_expect(RegCovStatus, 32'h1FF, (failed != 0) ? StBusError : 32'(tbc_status()),
               {what, " COV_STATUS"});
    reg_expect(RegIrqStatus, 1 << IrqCovDone, 1 << IrqCovDone, {what, " COV_DONE"});
    reg_wr(RegIrqStatus, 1 << IrqCovDone);
    u_tile.u_mem.cov_log_clear();
    cov_blocks_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // Setup and runs
  // ---------------------------------------------------------------------------
  // A chip and the monitor glue's tile model set up alike; both banks get
  // weights when both_banks is set
  task automatic cov_setup(input int tiles, input bit both_banks);
    int role;
    position = tiles - 1;
    chain_length = tiles;
    hop = (tiles > 1) ? 40 : 0;
    role = (chain_length == 1) ? 2 : (position == 0 ? 0 : (position == chain_length - 1 ? 2 : 1));
    tb_init(position, chain_length, seed, StimRandom, 1500);
    tbm_init(position);
    tbc_init();
    adjust_clear();
    cov_frame = 0;
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    tbm_reg(RegHopLatency, hop);
    void'(tbm_cmd(OpChain, position, chain_length, role, 0, 0, 0, -1, -1, 0));
    setup_pfb();
    void'(tbm_cmd(OpPfbLoad, 0, PfbUserAddr, 0, 0, 0, 0, TblPfbUser, -1, 0));
    void'(tbm_cmd(OpPfbLoad, 1, PfbFeedAddr, 0, 0, 0, 0, TblPfbFeed, -1, 0));
    setup_weights(0, 0, 0);
    void'(tbm_cmd(OpWload, 0, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA, -1, 0));
    if (both_banks) begin
      setup_weights(1, 1, 0);
      void'(tbm_cmd(OpWload, 1, 0, NumSlots, WgtAddr[1], 0, 0, TblWgtA + 1, -1, 0));
    end
    reg_wr(RegIrqEnable, 1 << IrqCovDone);
    mon_mirror = 1'b1;
  endtask

  // Enable, then steps of every lane from frame cov_frame
  task automatic cov_run(input longint steps);
    mon_enable(cov_frame, 1'b0);
    tb_acq_arm(cov_frame, 'hFFFF);
    tbm_start(cov_frame, 'hFFFF);
    u_lanes.lanes_start('hFFFF, SamplesPerStep * steps - 1);
  endtask

  // Every step out, then the disable on the chip and every model
  task automatic cov_finish(input longint steps);
    finish_run(steps);
    tbm_disable();
    tbc_disable();
    cov_frame += int'((steps + StepsPerFrame - 1) / StepsPerFrame);
  endtask

  // ---------------------------------------------------------------------------
  // cov: J = 16 at the top of the slot range, one frame, result write under
  // AW, W and B backpressure (also the reduced configuration)
  // ---------------------------------------------------------------------------
  task automatic test_cov_top();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int first = NumSlots - 16;
    cov_setup(1, 1'b0);
    cov_map_slots(0, first, 16, CovSub);
    cmd_run();
    cov_start(first, 16, 1, CovResultAddr, expected);
    u_tile.u_mem.aw_ready_pct = 30;
    u_tile.u_mem.w_ready_pct = 40;
    u_tile.u_mem.b_valid_pct = 20;
    cov_run(StepsPerFrame);
    cov_finish(StepsPerFrame);
    wait_cov_idle(100_000, "J = 16 at the top");
    cov_check_result(CovResultAddr, "J = 16 at the top");
    u_tile.u_mem.aw_ready_pct = 100;
    u_tile.u_mem.w_ready_pct = 100;
    u_tile.u_mem.b_valid_pct = 100;
    $display("memory: %0d cov blocks, %0d writes outstanding at most", u_tile.u_mem.cov_blocks,
             u_tile.u_mem.max_writes_seen);
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // cov-rules: every refusal, COV_BUSY while armed and while integrating, and
  // J = 2 from slot 0 with slot 1 on another sub-channel (MAP_MISMATCH)
  // ---------------------------------------------------------------------------
  task automatic test_cov_rules();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned addr = CovResultAddr;
    int unsigned page = CovResultAddr + 'h1000;
    cov_setup(1, 1'b0);
    cov_map_slots(0, 0, 2, CovSub, 1, CovSub + 1);
    cmd_run();

    // field checks, each a BAD_FIELD
    void'(cov_push(10, 11, 1, addr, 1'b0, OpCov | 'h100));
    void'(cov_push(10 | 'h1000, 11, 1, addr, 1'b0));
    void'(cov_push(10, 11 | 'h8000_0000, 1, addr, 1'b0));
    void'(cov_push(10, 11, 'h100, addr, 1'b0));
    void'(cov_push(10, 11, 1, addr, 1'b0, OpCov, 1));
    void'(cov_push(10, 11, 1, addr, 1'b0, OpCov, 0, 'h10));
    void'(cov_push(10, 10, 1, addr, 1'b0));
    void'(cov_push(11, 10, 1, addr, 1'b0));
    void'(cov_push(10, 26, 1, addr, 1'b0));
    void'(cov_push(NumSlots - 2, NumSlots, 1, addr, 1'b0));
    void'(cov_push(10, 11, 0, addr, 1'b0));
    void'(cov_push(10, 11, 1, addr + 8, 1'b0));
    void'(cov_push(10, 25, 1, page + 'h780, 1'b0));
    void'(cov_push(10, 11, 1, page + 'hFD0, 1'b0));
    if (mon_refused != 14) fail($sformatf("the model refused %0d of 14 covs", mon_refused));
    cmd_run();
    reg_expect(RegCovStatus, 1 << CovBusyBit, 0, "COV_BUSY after refused covs");

    // J = 2 from slot 0, a cov behind it while armed, and a field error
    // while busy
    cov_start(0, 2, 1, addr, expected);
    void'(cov_push(10, 25, 1, page + 'h770, 1'b1));
    void'(cov_push(10, 25, 1, page + 'h780, 1'b1));
    cmd_run();
    reg_expect(RegCovStatus, 1 << CovBusyBit, 1 << CovBusyBit, "COV_BUSY while armed");

    // one more while integrating, answered at once
    cov_run(StepsPerFrame);
    while (tb_steps_done() < 100) @(posedge clk);
    void'(cov_push(0, 15, 1, page, 1'b1));
    cmd_run(20_000);
    finish_run(StepsPerFrame);
    tbm_disable();
    tbc_disable();
    cov_frame++;
    wait_cov_idle(100_000, "J = 2 from slot 0");
    cov_check_result(addr, "J = 2 from slot 0");
    $display("cov-rules: %0d refusals", mon_refused);
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // cov-abort: disables before the window opens, right after reset and after
  // a frame strobe, one 40 steps into a window with SLVERR on an entry burst,
  // and one in the first step of a window after that (entries read zero) with
  // DECERR on the header
  // ---------------------------------------------------------------------------
  localparam int CovCutBeat = 300;

  task automatic test_cov_abort();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned addr_a = CovResultAddr;
    int unsigned addr_b = CovResultAddr + 'h1000;
    int unsigned addr_c = CovResultAddr + 'h2000;
    int unsigned addr_d = CovResultAddr + 'h3000;
    longint beat0_cycle, cut;
    cov_setup(1, 1'b0);
    cov_map_slots(0, 600, 4, CovSub);
    cov_map_slots(0, 1000, 16, CovSub + 3);
    cov_map_slots(0, 2001, 6, CovSub);
    cov_map_slots(0, NumSlots - 2, 2, CovSub);
    cmd_run();

    // enabled without a frame strobe, so the window never opens
    cov_start(600, 4, 1, addr_a, expected);
    mon_enable(0, 1'b0);
    repeat (2000) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    tbm_disable();
    tbc_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    wait_cov_idle(50_000, "disabled before the window");
    cov_check_result(addr_a, "disabled before the window");

    // a frame started, disabled before beat 0 of its step 0 leaves the adder
    cov_start(NumSlots - 2, 2, 1, addr_d, expected);
    tbc_hold(1);
    cov_run(1);
    while (tb_steps_done() < 1) @(posedge clk);
    reg_wr(RegCtrl, 0);
    cut = cycle - (step_last_cycle[0] + longint'(LatStepOut));
    dp_enabled = 1'b0;
    tb_model_disable();
    tbm_disable();
    tbc_disable();
    tbc_flush();
    $display("[%0d] disable %0d cycles before the nominal cycle of beat 0", cycle, -cut);
    if (cut >= 0) fail("the disable came after beat 0 of the window");
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    repeat (3 * StepCycles) @(posedge clk);
    out_steps_due = out_steps_seen();
    cov_frame++;
    wait_cov_idle(50_000, "disabled before beat 0 of the window");
    cov_check_result(addr_d, "disabled before beat 0 of the window");

    // 40 steps into a window, SLVERR on entry burst 2
    cov_start(1000, 16, 1, addr_b, expected);
    u_tile.u_mem.set_error_range(addr_b + 16 + 2 * 256, addr_b + 16 + 3 * 256, 1'b0, 1'b1, 2'b10);
    cov_run(40);
    cov_finish(40);
    wait_cov_idle(100_000, "disabled 40 steps into the window");
    u_tile.u_mem.clear_errors();
    cov_check_result(addr_b, "disabled 40 steps into the window", 1 << 2);

    // disable in step 0 of the window, beats held until the cut is known
    cov_start(2001, 6, 3, addr_c, expected);
    u_tile.u_mem.set_error_range(addr_c, addr_c + 16, 1'b0, 1'b1, 2'b11);
    tbc_hold(1);
    cov_run(3);
    while (tb_steps_done() < 1) @(posedge clk);
    beat0_cycle = step_last_cycle[0] + longint'(LatStepOut);
    while (cycle < beat0_cycle + CovCutBeat) @(posedge clk);
    reg_wr(RegCtrl, 0);
    cut = cycle - beat0_cycle;
    dp_enabled = 1'b0;
    tb_model_disable();
    tbm_disable();
    if (cut < 1 || cut >= 2001 / 2) begin
      fail($sformatf("the disable reached beat %0d, not between beat 0 and the named beats", cut));
    end
    $display("[%0d] disable %0d cycles after the nominal cycle of beat 0 of the window", cycle, cut);
    void'(tbc_release(cov_frame, 0, int'(cut)));
    tbc_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    repeat (3 * StepCycles) @(posedge clk);
    out_steps_due = out_steps_seen();
    cov_frame++;
    wait_cov_idle(50_000, "disabled in the first step");
    u_tile.u_mem.clear_errors();
    cov_check_result(addr_c, "disabled in the first step", 1 << 2);
    if (tbc_samples() != 0) fail("the model integrated the cut step");
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // cov-mon: tail of two, J = 16 from an odd slot beside a mon on three of
  // its slots, upstream beats of four steps degraded
  // ---------------------------------------------------------------------------
  task automatic test_cov_mon();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int mon_expected;
    int first = MonFirstSlot - 13;
    cov_setup(2, 1'b0);
    cov_map_slots(0, first, 16, MonSub);
    cmd_run();
    force u_tile.u_dut.casc_in_tuser_i = up_tuser_forced;
    up_degrade_frame = cov_frame;
    up_degrade_on = 1'b1;
    tbm_up_degraded(up_degrade_first, up_degrade_last);
    counter_adjust[CntCscDegraded] = up_degrade_last - up_degrade_first + 1;

    mon_expected = mon_push(MonFirstSlot, MonSub, 1, MonResultAddr, 1'b0);
    cmd_run();
    if (mon_expected == StOk) tbm_mon_arm(MonFirstSlot, MonSub, 1);
    cov_start(first, 16, 1, CovResultAddr, expected);
    cov_run(StepsPerFrame);
    cov_finish(StepsPerFrame);
    wait_mon_idle(50_000, "mon beside a cov");
    wait_cov_idle(100_000, "cov beside a mon");
    mon_check_result(MonResultAddr, "mon beside a cov");
    cov_check_result(CovResultAddr, "cov beside a mon");
    check_block_writes(AwIdMon, 1, MonBlockBeats, "mon block");
    up_degrade_on = 1'b0;
    release u_tile.u_dut.casc_in_tuser_i;
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // cov-commit: a window of three frames with a commit to bank 1 at its second
  // frame and a calibration adoption at its third
  // ---------------------------------------------------------------------------
  task automatic test_cov_commit();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int first = 1501;
    longint steps = 3 * StepsPerFrame;
    cov_setup(1, 1'b1);
    cov_map_slots(0, first, 8, CovSub);
    cov_map_slots(1, first, 8, CovSub);
    cmd_run();
    cov_start(first, 8, 3, CovResultAddr, expected);
    cov_run(steps);

    while (tb_steps_done() < 20) @(posedge clk);
    mon_cmd(OpCommit, 1, cov_frame + 1, 0, 0, 0, 0);
    cmd_run();
    while (tb_steps_done() < StepsPerFrame + 40) @(posedge clk);
    mon_reg_wr(RegElemGain + 4 * 3, 32'h2800_3000);
    mon_reg_wr(RegCalAdopt, 1);
    cov_finish(steps);
    reg_expect(RegStatus, 1 << StatusActiveBank, tb_model_active_bank() << StatusActiveBank,
               "ACTIVE_BANK after the commit");
    reg_expect(RegCalStatus, 32'h7FF, tb_model_cal_status(), "CAL_STATUS after the adoption");
    if (tb_model_active_bank() != 1) fail("the model did not swap to bank 1");
    wait_cov_idle(100_000, "three frames across a commit and an adoption");
    cov_check_result(CovResultAddr, "three frames across a commit and an adoption");
    if (tbc_byte(1) != 3) fail("the model saw no bank and calibration set change");
    mon_check_counters();
  endtask

  task automatic run_cov_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cov": begin
        watchdog = 1_500_000;
        `GDB_TB_TEST(test_cov_top())
      end
      "cov-rules": begin
        watchdog = 1_500_000;
        `GDB_TB_TEST(test_cov_rules())
      end
      "cov-abort": begin
        watchdog = 1_000_000;
        `GDB_TB_TEST(test_cov_abort())
      end
      "cov-mon": begin
        watchdog = 1_500_000;
        `GDB_TB_TEST(test_cov_mon())
      end
      "cov-commit": begin
        watchdog = 2_500_000;
        `GDB_TB_TEST(test_cov_commit())
      end
      default: found = 1'b0;
    endcase
  endtask
