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

  // ---------------------------------------------------------------------------
  // Port watch of the timing tests
  // ---------------------------------------------------------------------------
  // Edges are numbered by the cycle that ends at them, the value of cycle seen
  // by a process at that edge. A register read whose address is taken at edge
  // e returns the value of cycle e or e + 1, and irq_o in cycle e shows
  // IRQ_STATUS of that cycle.
  typedef struct {
    longint at;
    bit irq;
    int unsigned data;
  } cov_read_t;

  bit cov_watch_on = 1'b0;
  cov_read_t cov_reads[$];
  int unsigned axil_ar_addr[$];
  longint axil_ar_edge[$];
  bit axil_ar_irq[$];

  // Events of one cov, -1 until seen
  int unsigned cw_status_word = 0;
  longint cw_ring_ar, cw_ring_r, cw_status_aw;
  longint cw_cov_awvalid, cw_cov_aw, cw_head_aw, cw_head_b;
  longint cw_irq, cw_ctrl_aw, cw_ctrl_w;
  int cw_cov_bursts, cw_cov_resps;

  function automatic void cov_watch_arm(input int unsigned status_word);
    cw_status_word = status_word;
    cw_ring_ar = -1;
    cw_ring_r = -1;
    cw_status_aw = -1;
    cw_cov_awvalid = -1;
    cw_cov_aw = -1;
    cw_head_aw = -1;
    cw_head_b = -1;
    cw_irq = -1;
    cw_ctrl_aw = -1;
    cw_ctrl_w = -1;
    cw_cov_bursts = 0;
    cw_cov_resps = 0;
    cov_reads.delete();
    cov_watch_on = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axil_ar_addr.delete();
      axil_ar_edge.delete();
      axil_ar_irq.delete();
    end else begin
      // register reads, in order
      if (u_tile.axil_rvalid && u_tile.axil_rready && axil_ar_addr.size() != 0) begin
        cov_read_t r;
        int unsigned addr;
        addr = axil_ar_addr.pop_front();
        r.at = axil_ar_edge.pop_front();
        r.irq = axil_ar_irq.pop_front();
        r.data = u_tile.axil_rdata;
        if (cov_watch_on && addr == RegCovStatus) cov_reads.push_back(r);
      end
      if (u_tile.axil_arvalid && u_tile.axil_arready) begin
        axil_ar_addr.push_back(32'(u_tile.axil_araddr));
        axil_ar_edge.push_back(cycle);
        axil_ar_irq.push_back(irq);
      end

      if (cov_watch_on) begin
        // descriptor fetch and status write-back
        if (u_tile.axi_arvalid && u_tile.axi_arready && u_tile.axi_arid == 0 && cw_ring_ar < 0)
          cw_ring_ar = cycle;
        if (u_tile.axi_rvalid && u_tile.axi_rready && u_tile.axi_rid == 0 && u_tile.axi_rlast &&
            cw_ring_ar >= 0 && cw_ring_r < 0)
          cw_ring_r = cycle;
        if (u_tile.axi_awvalid && u_tile.axi_awready && u_tile.axi_awid == 0 &&
            cw_status_word >= u_tile.axi_awaddr &&
            cw_status_word < u_tile.axi_awaddr + 16 * (32'(u_tile.axi_awlen) + 1) &&
            cw_status_aw < 0)
          cw_status_aw = cycle;

        // cov block bursts and responses
        if (u_tile.axi_awvalid && u_tile.axi_awid == 3 && cw_cov_awvalid < 0)
          cw_cov_awvalid = cycle;
        if (u_tile.axi_awvalid && u_tile.axi_awready && u_tile.axi_awid == 3) begin
          cw_cov_bursts++;
          if (cw_cov_aw < 0) cw_cov_aw = cycle;
          if (u_tile.axi_awlen == 0 && cw_head_aw < 0) cw_head_aw = cycle;
        end
        if (u_tile.axi_bvalid && u_tile.axi_bready && u_tile.axi_bid == 3) begin
          cw_cov_resps++;
          if (cw_head_aw >= 0 && cw_head_b < 0) cw_head_b = cycle;
        end
        if (irq && cw_irq < 0) cw_irq = cycle;

        // CTRL writes
        if (u_tile.axil_awvalid && u_tile.axil_awready && u_tile.axil_awaddr == 12'(RegCtrl))
          cw_ctrl_aw = cycle;
        if (u_tile.axil_wvalid && u_tile.axil_wready) cw_ctrl_w = cycle;
      end
    end
  end

  // COV_STATUS read in every third or fourth cycle, so that both parities of
  // the edge are sampled
  bit cov_poll_on = 1'b0;
  bit cov_poll_running = 1'b0;

  task automatic cov_poller();
    cov_poll_running = 1'b1;
    while (cov_poll_on) begin
      // The port watch takes the data with its timing
      /* verilator lint_off UNUSEDSIGNAL */
      int unsigned data;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [1:0] resp;
      u_tile.u_drv.read(12'(RegCovStatus), data, resp);
      if (resp != 2'b00) fail("COV_STATUS read answered with an error");
      // The driver is free at a falling edge, and another caller waiting for
      // it checks there. Without a free falling edge the poller took the
      // driver again at once and starved the control server.
      repeat ($urandom_range(2, 1)) @(negedge clk);
      #2;
    end
    cov_poll_running = 1'b0;
  endtask

  task automatic cov_poll_stop();
    cov_poll_on = 1'b0;
    while (cov_poll_running) @(posedge clk);
  endtask

  // CTRL write straight on the driver; cw_ctrl_taken is the edge of its
  // handshake
  longint cw_ctrl_taken = -1;

  task automatic cov_ctrl_write(input int unsigned value);
    logic [1:0] resp;
    u_tile.u_drv.write(12'(RegCtrl), value, resp);
    if (resp != 2'b00) fail($sformatf("CTRL write of %0d answered %0d", value, resp));
    cw_ctrl_taken = (cw_ctrl_aw > cw_ctrl_w) ? cw_ctrl_aw : cw_ctrl_w;
  endtask

  // ---------------------------------------------------------------------------
  // cov-busy: COV_STATUS read in every third or fourth cycle through every
  // phase of a cov, its result written with AWREADY, WREADY and BVALID held
  // ---------------------------------------------------------------------------
  localparam int CovBusyFirst = 1200;
  localparam int CovHoldAw = 600;
  localparam int CovHoldW = 600;
  localparam int CovHoldB = 1500;
  localparam int CovMinReads = 20;

  // The memory holds the first AW of the block, then its first W beat, then
  // the header's response, each for a fixed time, with random readies between
  task automatic cov_stall_writes();
    longint t0;
    while (tb_steps_done() < StepsPerFrame - 4) @(posedge clk);
    u_tile.u_mem.aw_ready_pct = 0;
    u_tile.u_mem.w_ready_pct = 0;
    u_tile.u_mem.b_valid_pct = 20;
    t0 = cycle;
    while (cw_cov_awvalid < 0 && cycle - t0 < 3 * StepCycles * 4) @(posedge clk);
    repeat (CovHoldAw) @(posedge clk);
    u_tile.u_mem.aw_ready_pct = 30;
    while (cw_cov_aw < 0 && cycle - t0 < 3 * StepCycles * 4) @(posedge clk);
    repeat (CovHoldW) @(posedge clk);
    u_tile.u_mem.w_ready_pct = 40;
    while (cw_head_aw < 0 && cycle - t0 < 3 * StepCycles * 8) @(posedge clk);
    u_tile.u_mem.b_valid_pct = 0;
    repeat (CovHoldB) @(posedge clk);
    u_tile.u_mem.aw_ready_pct = 100;
    u_tile.u_mem.w_ready_pct = 100;
    u_tile.u_mem.b_valid_pct = 100;
  endtask

  task automatic test_cov_busy();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned addr = CovResultAddr;
    int unsigned prev, result;
    longint t_enable, t_open, t_close, t0;
    longint last_busy = -1;
    longint first_clear = -1;
    int phase_reads[8];
    string phase_names[8] = '{"before the descriptor", "armed while disabled",
                              "armed while enabled", "window open", "window ended",
                              "entry bursts", "header response", "after COV_DONE"};
    int state = 0;
    int bad = 0;
    cov_setup(1, 1'b0);
    cov_map_slots(0, 600, 2, CovSub);
    cov_map_slots(0, CovBusyFirst, 16, CovSub);
    cmd_run();

    // a cov aborted before its window, so that COV_STATUS holds ABORTED
    cov_start(600, 2, 1, addr + 'h1000, expected);
    mon_enable(0, 1'b0);
    repeat (2000) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    tbm_disable();
    tbc_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    wait_cov_idle(50_000, "aborted before the window");
    cov_check_result(addr + 'h1000, "aborted before the window");
    prev = 32'(tbc_status());

    // J = 16 under continuous reads, with a cov refused as COV_BUSY while armed
    cov_watch_arm(RingBase + 32 * ring_prod + 28);
    cov_poll_on = 1'b1;
    fork
      cov_poller();
    join_none
    repeat (50) @(posedge clk);
    cov_start(CovBusyFirst, 16, 1, addr, expected);
    void'(cov_push(10, 25, 1, addr + 'h2000, 1'b1));
    cmd_run();
    repeat (500) @(posedge clk);

    fork
      cov_stall_writes();
      begin
        while (tb_steps_done() < 1) @(posedge clk);
        t_open = step_last_cycle[0] + longint'(LatStepOut);
      end
    join_none
    t_enable = cycle;
    cov_run(StepsPerFrame);
    cov_finish(StepsPerFrame);
    t_close = step_last_cycle[(StepsPerFrame - 1) % 64] + longint'(LatStepOut) +
        longint'((CovBusyFirst + 15) / 2);
    t0 = cycle;
    while (cw_irq < 0 && cycle - t0 < 50_000) @(posedge clk);
    repeat (300) @(posedge clk);
    cov_poll_stop();
    cov_watch_on = 1'b0;
    result = 32'(tbc_status());
    if (cw_irq < 0) fail("COV_DONE never raised irq_o");

    $display("cov-busy: descriptor in at %0d, status written at %0d, enabled at %0d, window %0d to %0d",
             cw_ring_r, cw_status_aw, t_enable, t_open, t_close);
    $display("cov-busy: first cov AW valid at %0d, taken at %0d, header AW at %0d, header B at %0d, irq_o at %0d, %0d bursts, %0d responses",
             cw_cov_awvalid, cw_cov_aw, cw_head_aw, cw_head_b, cw_irq, cw_cov_bursts,
             cw_cov_resps);
    if (cw_ring_r < 0 || cw_status_aw < 0 || cw_cov_aw < 0 || cw_head_aw < 0 || cw_head_b < 0) begin
      fail("cov-busy: an event of the cov was not seen at the memory port");
    end
    if (cw_irq >= 0 && cw_irq <= cw_head_b) begin
      fail($sformatf("irq_o rose at %0d, before the header's write response at %0d", cw_irq,
                     cw_head_b));
    end

    // every read against the phase it fell in
    foreach (phase_reads[i]) phase_reads[i] = 0;
    foreach (cov_reads[n]) begin
      cov_read_t r = cov_reads[n];
      bit busy = r.data[CovBusyBit];
      int unsigned outcome = r.data[7:0];
      string why = "";
      int phase = -1;
      if (r.at <= cw_ring_r) phase = 0;
      else if (r.at > cw_status_aw && r.at < t_enable) phase = 1;
      else if (r.at >= t_enable && r.at < t_open) phase = 2;
      else if (r.at >= t_open && r.at < t_close) phase = 3;
      else if (r.at >= t_close && r.at < cw_cov_aw) phase = 4;
      else if (r.at >= cw_cov_aw && r.at < cw_head_aw) phase = 5;
      else if (r.at >= cw_head_aw && r.at < cw_head_b) phase = 6;
      else if (cw_irq >= 0 && r.at >= cw_irq) phase = 7;
      if (phase >= 0) phase_reads[phase]++;

      // idle with the earlier outcome, busy with it, then idle with the
      // result, never back
      case (state)
        0: begin
          if (busy && outcome == prev) state = 1;
          else if (busy || outcome != prev) why = "left the earlier outcome before it was busy";
        end
        1: begin
          if (!busy && outcome == result) state = 2;
          else if (!busy || outcome != prev) why = "changed while busy, or cleared without the result";
        end
        default: if (busy || outcome != result) why = "changed after it cleared";
      endcase

      // the phase bounds from the ports
      if (why == "" && r.at <= cw_ring_r && state != 0) why = "busy before the descriptor arrived";
      if (why == "" && r.at > cw_status_aw && r.at < cw_head_b && state != 1)
        why = "not busy between the status write and the header response";
      if (why == "" && cw_irq >= 0 && r.at >= cw_irq && state != 2)
        why = "busy in a cycle in which COV_DONE is raised";
      if (why == "" && r.irq && busy) why = "busy while irq_o is high";

      if (busy && r.at > last_busy) last_busy = r.at;
      if (state == 2 && first_clear < 0) first_clear = r.at;
      if (why != "") begin
        if (bad < 8) begin
          fail($sformatf("COV_STATUS %h read at edge %0d (irq_o %0d): %s", r.data, r.at, r.irq,
                         why));
        end
        bad++;
      end
    end
    $display("cov-busy: %0d COV_STATUS reads, %0d wrong, earlier outcome %02h, result %02h",
             cov_reads.size(), bad, prev, result);
    foreach (phase_reads[i]) begin
      $display("cov-busy: %0d reads %s", phase_reads[i], phase_names[i]);
      if (phase_reads[i] < CovMinReads) begin
        fail($sformatf("only %0d COV_STATUS reads %s", phase_reads[i], phase_names[i]));
      end
    end
    $display("cov-busy: last busy read at header response %0d, first idle read at %0d, irq_o at %0d",
             last_busy - cw_head_b, first_clear - cw_head_b, cw_irq - cw_head_b);
    if (state != 2) fail("COV_BUSY never cleared");

    wait_cov_idle(1000, "J = 16 under continuous reads");
    cov_check_result(addr, "J = 16 under continuous reads");
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // cov-disable-sweep: CTRL.ENABLE cleared at every edge from a few before the
  // descriptor's last read beat to a few after its status write, so that one
  // offset clears ENABLED in the cycle that accepts the cov
  // ---------------------------------------------------------------------------
  localparam int SweepFirst = 600;
  localparam int SweepSlots = 2;
  localparam longint SweepHold = 3000;
  localparam longint SweepBefore = 4;
  localparam longint SweepAfter = 4;
  localparam longint SweepCalibrate = 300;

  longint sweep_fetch = 0;
  longint sweep_lead = 0;
  int unsigned sweep_prev = 0;

  // One cov with ENABLE cleared at edge (descriptor's last beat + offset)
  task automatic cov_sweep_once(input longint offset, input bit run_frame, output bit armed,
                                output longint seen_offset, output longint status_at);
    int unsigned addr = CovResultAddr;
    int unsigned desc = RingBase + 32 * ring_prod;
    int unsigned words[8];
    int unsigned value;
    logic [1:0] resp;
    int expected;
    longint t0, target, ctrl_edge;
    string what;
    armed = 1'b0;
    seen_offset = 0;
    status_at = 0;

    // enabled, without a frame strobe
    cov_ctrl_write(CtrlEnable);
    drv_wait_status(StatusEnabled, 1'b1, 10_000);

    cov_fill(addr, SweepSlots);
    expected = tbc_check(int'(OpCov), SweepFirst, SweepFirst + SweepSlots - 1, 1, int'(addr), 0, 0, 0);
    if (expected != StOk) fail($sformatf("the model refused the cov with %02h", expected));
    words = '{32'(OpCov), SweepFirst, SweepFirst + SweepSlots - 1, 1, addr, 0, 0, 0};
    for (int i = 0; i < 8; i++) u_tile.u_mem.write32(desc + 4 * i, words[i]);
    ring_prod = (ring_prod + 1) % RingEntries;
    u_tile.u_mem.cov_log_clear();
    cov_slots = SweepSlots;
    cov_watch_arm(desc + 28);

    // doorbell, then the disable timed from the descriptor's read address
    u_tile.u_drv.write(12'(RegRingProd), ring_prod, resp);
    if (resp != 2'b00) fail("RING_PROD write refused");
    t0 = cycle;
    while (cw_ring_ar < 0 && cycle - t0 < 10_000) @(posedge clk);
    if (cw_ring_ar < 0) begin
      fail("the cov descriptor was never fetched");
      return;
    end
    target = cw_ring_ar + sweep_fetch + offset;
    while (cycle < target - sweep_lead) @(posedge clk);
    cov_ctrl_write(0);
    ctrl_edge = cw_ctrl_taken;
    while (cw_status_aw < 0 && cycle - t0 < 20_000) @(posedge clk);
    if (cw_ring_r < 0 || cw_status_aw < 0) begin
      fail("the cov descriptor was not read or its status not written");
      return;
    end
    seen_offset = ctrl_edge - cw_ring_r;
    status_at = cw_status_aw - cw_ring_r;
    what = $sformatf("disable at %0d", seen_offset);
    drv_wait_status(StatusEnabled, 1'b0, 10_000);

    // a block written at once shows a cov accepted before the disable
    while (cw_cov_awvalid < 0 && cycle < ctrl_edge + SweepHold) @(posedge clk);
    armed = (cw_cov_awvalid < 0);
    if (ctrl_edge < cw_ring_r && !armed) begin
      fail($sformatf("%s: aborted, but ENABLE cleared before the descriptor arrived", what));
    end
    if (ctrl_edge > cw_status_aw && armed) begin
      fail($sformatf("%s: still armed, but ENABLE cleared after the status write", what));
    end

    if (armed) begin
      // armed across the disable: silent and busy until the next enable
      drv_expect(RegCovStatus, 32'h1FF, (1 << CovBusyBit) | sweep_prev, {what, ", armed"});
      drv_expect(RegIrqStatus, 1 << IrqCovDone, 0, {what, ", armed"});
      if (cw_irq >= 0) fail($sformatf("%s: irq_o rose while the cov was armed", what));
      tbc_arm(SweepFirst, SweepSlots, 1);
      if (run_frame) begin
        cov_watch_on = 1'b0;
        cov_run(StepsPerFrame);
        cov_finish(StepsPerFrame);
        wait_cov_idle(100_000, {what, ", run on the next enable"});
        cov_check_result(addr, {what, ", run on the next enable"});
        if (tbc_status() != StOk || tbc_samples() != StepsPerFrame) begin
          fail($sformatf("%s: the model window ended with %02h after %0d samples", what,
                         tbc_status(), tbc_samples()));
        end
      end else begin
        cov_ctrl_write(CtrlEnable);
        drv_wait_status(StatusEnabled, 1'b1, 10_000);
        repeat (1000) @(posedge clk);
        if (cw_cov_awvalid >= 0) fail($sformatf("%s: block written while armed and enabled", what));
        cov_ctrl_write(0);
        drv_wait_status(StatusEnabled, 1'b0, 10_000);
        tbc_disable();
        wait_cov_idle(20_000, {what, ", aborted by the next disable"});
        cov_check_result(addr, {what, ", aborted by the next disable"});
      end
    end else begin
      tbc_arm(SweepFirst, SweepSlots, 1);
      tbc_disable();
      wait_cov_idle(20_000, {what, ", aborted"});
      cov_check_result(addr, {what, ", aborted"});
    end
    cov_watch_on = 1'b0;
    sweep_prev = 32'(tbc_status());

    value = u_tile.u_mem.read32(desc + 28);
    if (value[7:0] != 8'(expected)) begin
      fail($sformatf("%s: descriptor status %02h, expected %02h", what, value[7:0], expected));
    end
    drv_expect(RegRingCons, 32'hFFFF, ring_prod, {what, ", RING_CONS"});
  endtask

  task automatic test_cov_disable_sweep();
    bit armed;
    longint seen, status_at, first_offset, last_offset;
    longint boundary = -1000;
    int changes = 0;
    bit outcome[longint];
    cov_setup(1, 1'b0);
    cov_map_slots(0, SweepFirst, SweepSlots, CovSub);
    cmd_run();
    // fixed timing on the memory port, so each run repeats the last
    u_tile.u_mem.set_backpressure(100);
    sweep_prev = 0;

    // calibration: a disable long after the status write
    sweep_fetch = 0;
    sweep_lead = 0;
    cov_sweep_once(SweepCalibrate, 1'b0, armed, seen, status_at);
    if (armed) fail("calibration cov not aborted");
    sweep_fetch = cw_ring_r - cw_ring_ar;
    sweep_lead = seen - (SweepCalibrate - sweep_fetch);
    $display("cov-disable-sweep: descriptor read in %0d cycles, status written %0d after its last beat, CTRL write lead %0d",
             sweep_fetch, status_at, sweep_lead);
    first_offset = -SweepBefore;
    last_offset = status_at + SweepAfter;

    for (longint k = first_offset; k <= last_offset; k++) begin
      cov_sweep_once(k, 1'b0, armed, seen, status_at);
      if (seen != k) fail($sformatf("disable aimed at %0d landed at %0d", k, seen));
      outcome[seen] = armed;
      if (armed) begin
        $display("cov-disable-sweep: disable at %0d, status write at %0d: armed until the next enable",
                 seen, status_at);
      end else begin
        $display("cov-disable-sweep: disable at %0d, status write at %0d: aborted at once", seen,
                 status_at);
      end
    end

    // one change, from armed to aborted, inside the range
    for (longint k = first_offset; k <= last_offset; k++) begin
      if (!outcome.exists(k)) fail($sformatf("offset %0d was not run", k));
      else if (k > first_offset && outcome.exists(k - 1) && outcome[k] != outcome[k - 1]) begin
        changes++;
        if (outcome[k - 1] && !outcome[k]) boundary = k - 1;
        else fail($sformatf("aborted at %0d but armed at %0d", k - 1, k));
      end
    end
    if (changes != 1) fail($sformatf("%0d outcome changes over the sweep, one expected", changes));
    $display("cov-disable-sweep: last armed offset %0d, the acceptance cycle if the chip keeps the rule for a disable in that cycle",
             boundary);

    // the last armed offset again, then a whole window after the next enable
    if (boundary > -1000) begin
      cov_sweep_once(boundary, 1'b1, armed, seen, status_at);
      if (!armed || seen != boundary) begin
        fail($sformatf("offset %0d repeated at %0d was not armed", boundary, seen));
      end
    end
    reg_expect(RegIrqStatus, 1 << IrqCmdError, 0, "CMD_ERROR after the sweep");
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
      "cov-busy": begin
        watchdog = 1_500_000;
        `GDB_TB_TEST(test_cov_busy())
      end
      "cov-disable-sweep": begin
        watchdog = 1_500_000;
        `GDB_TB_TEST(test_cov_disable_sweep())
      end
      default: found = 1'b0;
    endcase
  endtask
