// -----------------------------------------------------------------------------
// gdb_tests_null.svh : closed-loop nulling on the element covariance
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Plan of the run, as in dv/py/cov_null.py
  // ---------------------------------------------------------------------------
  // Scenario slot records: the element slots, then the conventional and the
  // nulled slot, which share one beat
  localparam int NullElems = 16;
  localparam int NullConvRecord = 16;
  localparam int NullNullRecord = 17;
  localparam int unsigned NullCovAddr = 32'h0069_0000;
  localparam int NullSwapFrame = 2;
  localparam int NullLastCommitStep = StepsPerFrame + 200;

  // ---------------------------------------------------------------------------
  // State of the test
  // ---------------------------------------------------------------------------
  string null_python_bin = "";
  string null_script = "";
  string null_case = "base";
  bit null_capture_on = 1'b0;
  int null_elem_slot = 0;
  int null_conv_slot = 0;
  int null_null_slot = 0;
  int null_conv_i[int];
  int null_conv_q[int];
  int null_null_i[int];
  int null_null_q[int];
  int null_bank[int];

  // ---------------------------------------------------------------------------
  // Beamlets of both slots at the cascade output
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (null_capture_on && rst_n && casc_out_tvalid && casc_out_tready) begin
      gdb_ctag_t tag;
      tag = casc_out_tuser;
      if (int'(tag.beat) == null_conv_slot / 2) begin
        int m;
        m = int'(tag.frame) * StepsPerFrame + int'(tag.step);
        null_conv_i[m] = int'(signed'(casc_out_tdata[23:0]));
        null_conv_q[m] = int'(signed'(casc_out_tdata[47:24]));
        null_null_i[m] = int'(signed'(casc_out_tdata[71:48]));
        null_null_q[m] = int'(signed'(casc_out_tdata[95:72]));
        null_bank[m] = int'(tag.bank);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Files and the Python side
  // ---------------------------------------------------------------------------
  function automatic bit null_python(input string action);
    string command;
    int status;
    if (null_python_bin == "" || null_script == "") begin
      fail("+python and +nullpy name no interpreter and script");
      return 1'b0;
    end
    command = $sformatf("%s %s %s %s --case %s", null_python_bin, null_script, action, out_dir,
                        null_case);
    $display("[%0d] running %s", cycle, command);
    $fflush();
    status = $system(command);
    if (status != 0) begin
      fail($sformatf("cov_null.py %s exited with status %0d", action, status));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Header fields and entries of the chip's cov block, for the weights
  function automatic void null_write_cov(input int unsigned addr);
    int fd;
    int k = 0;
    int unsigned word0 = u_tile.u_mem.read32(addr);
    int unsigned word1 = u_tile.u_mem.read32(addr + 4);
    fd = $fopen({out_dir, "/cov_result.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write cov_result.txt");
      return;
    end
    $fdisplay(fd, "status %0d", word0[7:0]);
    $fdisplay(fd, "flags %0d", word0[15:8]);
    $fdisplay(fd, "slots %0d", word0[23:16]);
    $fdisplay(fd, "first_slot %0d", word1[15:0]);
    $fdisplay(fd, "first_frame %0d", word1[31:16]);
    $fdisplay(fd, "samples %0d", u_tile.u_mem.read32(addr + 8));
    $fdisplay(fd, "degraded %0d", u_tile.u_mem.read32(addr + 12));
    for (int a = 0; a < NullElems; a++) begin
      for (int b = a; b < NullElems; b++) begin
        int unsigned base = addr + 16 * (k + 1);
        logic signed [63:0] re, im;
        re = {u_tile.u_mem.read32(base + 4), u_tile.u_mem.read32(base)};
        im = {u_tile.u_mem.read32(base + 12), u_tile.u_mem.read32(base + 8)};
        $fdisplay(fd, "entry %0d %0d %0d %0d", a, b, re, im);
        k++;
      end
    end
    $fclose(fd);
  endfunction

  function automatic void null_write_beamlets();
    int fd;
    fd = $fopen({out_dir, "/null_beamlets.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write null_beamlets.txt");
      return;
    end
    $fdisplay(fd, "# slot step bank i q");
    foreach (null_bank[m]) begin
      $fdisplay(fd, "%0d %0d %0d %0d %0d", null_conv_slot, m, null_bank[m], null_conv_i[m],
                null_conv_q[m]);
      $fdisplay(fd, "%0d %0d %0d %0d %0d", null_null_slot, m, null_bank[m], null_null_i[m],
                null_null_q[m]);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Setup: head of two, the scenario's weights in both banks and its slots
  // mapped in both, on the chip and the monitor glue's tile model
  // ---------------------------------------------------------------------------
  task automatic null_setup(output int steps);
    position = 0;
    chain_length = 2;
    hop = 0;
    tb_init(position, chain_length, seed, StimRandom, 0);
    tbm_init(position);
    tbc_init();
    adjust_clear();
    cov_frame = 0;
    steps = tb_scenario({out_dir, "/null_scenario.txt"});
    if (steps <= 0) fail("nulling scenario holds no steps");
    null_elem_slot = tb_scen_slot(0, 0);
    null_conv_slot = tb_scen_slot(NullConvRecord, 0);
    null_null_slot = tb_scen_slot(NullNullRecord, 0);
    if (tb_scen_nslots() != NullNullRecord + 1 || null_conv_slot % 2 != 0 ||
        null_null_slot != null_conv_slot + 1) begin
      fail($sformatf("scenario slots %0d, conventional %0d, nulled %0d", tb_scen_nslots(),
                     null_conv_slot, null_null_slot));
    end
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    tbm_reg(RegHopLatency, hop);
    void'(tbm_cmd(OpChain, position, chain_length, 0, 0, 0, 0, -1, -1, 0));
    setup_pfb();
    void'(tbm_cmd(OpPfbLoad, 0, PfbUserAddr, 0, 0, 0, 0, TblPfbUser, -1, 0));
    void'(tbm_cmd(OpPfbLoad, 1, PfbFeedAddr, 0, 0, 0, 0, TblPfbFeed, -1, 0));
    mon_reg_wr(RegFftAScale, tb_scen_a_scale());
    mon_reg_wr(RegFftSScale, tb_scen_s_scale());
    for (int bank = 0; bank < 2; bank++) begin
      setup_weights(bank, 0, 2, 1'b0);
      void'(tbm_cmd(OpWload, bank, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA, -1, 0));
      for (int i = 0; i < tb_scen_nslots(); i++) begin
        mon_cmd(OpMap, bank, tb_scen_slot(i, 0), tb_scen_slot(i, 1), tb_scen_slot(i, 2),
                tb_scen_slot(i, 3) & 'hFFFF, 1);
      end
    end
    cmd_run();
    reg_wr(RegIrqEnable, 1 << IrqCovDone);
    mon_mirror = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // null: element covariance of the first frame, nulling weights from it
  // loaded into the standby bank and committed for the third frame, the
  // interferer's suppression measured there against the model
  // ---------------------------------------------------------------------------
  task automatic test_null();
    // The status cov_start returns is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    int expected;
    /* verilator lint_on UNUSEDSIGNAL */
    int steps;
    if (!null_python("scenario")) return;
    null_setup(steps);

    // the cov is armed while disabled, so its window is the first frame
    cov_start(null_elem_slot, NullElems, 1, NullCovAddr, expected);
    null_capture_on = 1'b1;
    cov_run(steps);
    wait_cov_idle(StepsPerFrame * StepCycles * 3 / 2, "element covariance");
    cov_check_result(NullCovAddr, "element covariance");
    null_write_cov(NullCovAddr);

    // the weights are computed while the chip runs on, no cycle passes
    if (null_python("weights")) begin
      if (tb_scenario({out_dir, "/null_update.txt"}) != steps) fail("nulling update unreadable");
      table_to_mem(TblWgtA, WgtAddr[1]);
      if (tb_steps_done() >= NullLastCommitStep) begin
        fail($sformatf("weights ready at step %0d, after the last step %0d for the commit",
                       tb_steps_done(), NullLastCommitStep));
      end
      mon_cmd(OpWload, 1, null_null_slot, 1, WgtAddr[1] + 64 * null_null_slot, 0, 0, TblWgtA);
      mon_cmd(OpCommit, 1, NullSwapFrame, 0, 0, 0, 0);
      cmd_run();
      $display("[%0d] nulling weights loaded and committed for frame %0d at step %0d", cycle,
               NullSwapFrame, tb_steps_done());
    end

    cov_finish(steps);
    null_capture_on = 1'b0;
    reg_expect(RegStatus, 1 << StatusActiveBank, 1 << StatusActiveBank, "ACTIVE_BANK after the swap");
    if (tb_model_active_bank() != 1) fail("the model did not swap to bank 1");
    null_write_beamlets();
    $display("null: %0d steps of the conventional and the nulled slot captured", null_bank.num());
    void'(null_python("check"));
    mon_check_counters();
  endtask

  task automatic run_null_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "null", "null-seed2", "null-two": begin
        watchdog = 2_000_000;
        is_tail = 1'b0;
        void'($value$plusargs("python=%s", null_python_bin));
        void'($value$plusargs("nullpy=%s", null_script));
        void'($value$plusargs("nullcase=%s", null_case));
        `GDB_TB_TEST(test_null())
      end
      default: found = 1'b0;
    endcase
  endtask
