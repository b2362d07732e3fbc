// -----------------------------------------------------------------------------
// gdb_tests_buserr.svh : memory and control port error responses
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Registers, bits and addresses
  // ---------------------------------------------------------------------------
  localparam int unsigned RegRingErrAddr = 'h05C;
  localparam int unsigned RegElemDelay = 'h0C0;
  localparam int unsigned RegOutside = 'h7F0;
  localparam int unsigned RegGap = 'h07C;

  localparam int unsigned IrqRingError = 6;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam int unsigned ErrMonAddr = 32'h0068_0000;
  localparam int unsigned ErrStatsAddr = 32'h0069_0000;
  localparam int unsigned ErrWloadSlots = 600;
  localparam int unsigned ErrWloadGood = 300;
  localparam int unsigned ErrRunSteps = 30;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Descriptor whose fetch will fail. Neither model sees it, because the chip
  // never learns its content.
  function automatic int unsigned lost_push(input int unsigned w0, input int unsigned w1,
                                            input int unsigned w2, input int unsigned w3,
                                            input int unsigned w4, input int unsigned w5,
                                            input int unsigned w6);
    pending_t p;
    int unsigned addr = RingBase + 32 * ring_prod;
    p.w = '{w0, w1, w2, w3, w4, w5, w6, 0};
    for (int i = 0; i < 8; i++) u_tile.u_mem.write32(addr + 4 * i, p.w[i]);
    p.model_value = StRingError;
    p.index = ring_prod;
    pending.push_back(p);
    ring_prod = (ring_prod + 1) % RingEntries;
    return addr;
  endfunction

  // Write responses reach the chip a memory latency after the data
  task automatic mem_drain();
    repeat (3 * MemLatency) @(posedge clk);
  endtask

  task automatic raw_write_expect(input int unsigned addr, input int unsigned data,
                                  input logic [1:0] resp, input string what);
    srv(SrvRawWrite, addr, data);
    if (srv_resp != resp) fail($sformatf("%s: write of %h answered %0d", what, addr, srv_resp));
  endtask

  // The control server is idle between calls, so the driver is free
  task automatic raw_read_expect(input int unsigned addr, input logic [1:0] resp,
                                 input string what, output int unsigned data);
    logic [AxilDataW-1:0] rdata;
    logic [1:0] seen;
    u_tile.u_drv.read(12'(addr), rdata, seen);
    if (seen != resp) fail($sformatf("%s: read of %h answered %0d", what, addr, seen));
    data = rdata;
  endtask

  task automatic irq_expect_clear(input int unsigned bits, input string what);
    reg_expect(RegIrqStatus, bits, bits, what);
    reg_wr(RegIrqStatus, 32'h7FF);
  endtask

  // ---------------------------------------------------------------------------
  // buserr: SLVERR and DECERR on every memory path, control port SLVERR
  // ---------------------------------------------------------------------------
  task automatic test_buserr();
    int unsigned held[NumCounters];
    int unsigned value;
    int unsigned addr;
    int expected;
    logic [1:0] resp;
    position = 0;
    chain_length = 1;
    watchdog = 3_000_000;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    tbm_init(position);
    adjust_clear();
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    reg_wr(RegIrqEnable, 32'h7FF);

    // Control port: read-only registers, addresses outside the map, a delay
    // above 64
    raw_write_expect(RegId, 32'h1234_5678, RespSlvErr, "ID");
    reg_expect(RegId, 32'hFFFF_FFFF, 32'h4744_4246, "ID after a refused write");
    raw_write_expect(RegRingCons, 32'h0000_0005, RespSlvErr, "RING_CONS");
    reg_expect(RegRingCons, 32'hFFFF_FFFF, 0, "RING_CONS after a refused write");
    raw_write_expect(RegCounter + 4 * CntCmdRefused, 32'h0000_0009, RespSlvErr, "COUNTER[38]");
    reg_expect(RegCounter + 4 * CntCmdRefused, 32'hFFFF_FFFF, 0,
               "COUNTER[38] after a refused write");
    raw_write_expect(RegOutside, 32'hFFFF_FFFF, RespSlvErr, "outside the map");
    raw_write_expect(RegElemDelay + 4 * 3, 65, RespSlvErr, "ELEM_DELAY[3] of 65");
    reg_expect(RegElemDelay + 4 * 3, 32'hFFFF_FFFF, 0, "ELEM_DELAY[3] after a refused write");
    raw_read_expect(RegOutside, RespSlvErr, "outside the map", value);
    raw_read_expect(RegGap, RespSlvErr, "gap after COV_STATUS", value);
    raw_read_expect(RegElemDelay + 4 * 3, RespOkay, "ELEM_DELAY[3]", value);
    if (value != 0) fail($sformatf("ELEM_DELAY[3] reads %0d after a refused write", value));

    // Setup, mirrored into the monitor glue
    setup_chain();
    void'(tbm_cmd(OpChain, position, chain_length, 2, 0, 0, 0, -1, -1, 0));
    setup_pfb();
    void'(tbm_cmd(OpPfbLoad, 0, PfbUserAddr, 0, 0, 0, 0, TblPfbUser, -1, 0));
    void'(tbm_cmd(OpPfbLoad, 1, PfbFeedAddr, 0, 0, 0, 0, TblPfbFeed, -1, 0));
    setup_weights(0, 0, 0);
    void'(tbm_cmd(OpWload, 0, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA, -1, 0));
    for (int i = 0; i < 32; i++) begin
      mon_cmd(OpMap, 0, i * 64, (i * 41) % 256, 100 + i * 37, 11000 + 300 * i, 1);
    end
    for (int r = 0; r < 3; r++) mon_cmd(OpMap, 0, MonFirstSlot + r, MonSub, 0, 9000 + r, 1);
    cmd_run();

    // Ring reads: the middle of three descriptors fails and never runs, so
    // the bin it names stays free for the map after it
    for (int k = 0; k < 2; k++) begin
      int slot = 2001 + 8 * k;
      int bin = 1500 + 8 * k;
      resp = (k == 0) ? RespSlvErr : RespDecErr;
      mon_cmd(OpMap, 0, slot, 17, bin - 1, 8000, 1);
      addr = lost_push(OpMap, 0, slot + 1, 18, bin, 8100, 1);
      mon_cmd(OpMap, 0, slot + 2, 19, bin + 1, 8200, 1);
      u_tile.u_mem.set_error_range(addr, addr + 32, 1'b1, 1'b0, resp);
      cmd_run();
      mem_drain();
      u_tile.u_mem.clear_errors();
      reg_expect(RegRingErrAddr, 32'hFFFF_FFFF, addr, "RING_ERR_ADDR after a failed fetch");
      irq_expect_clear((1 << IrqRingError) | (1 << IrqCmdError), "RING_ERROR after a failed fetch");
      mon_cmd(OpMap, 0, slot + 3, 20, bin, 8300, 1);
      cmd_run();
    end

    // Table reads: partial wload, bank 1 invalid, a commit to it refused,
    // then a whole reload
    tb_make_weights(1, 0);
    table_to_mem(TblWgtA + 1, WgtAddr[1]);
    for (int k = 0; k < 2; k++) begin
      int good = ErrWloadGood + 50 * k;
      resp = (k == 0) ? RespSlvErr : RespDecErr;
      addr = WgtAddr[1] + 64 * good;
      u_tile.u_mem.set_error_range(addr, addr + 64, 1'b1, 1'b0, resp);
      mon_cmd(OpWload, 1, 0, ErrWloadSlots, WgtAddr[1], 0, 0, TblWgtA + 1, good * WloadWords);
      cmd_run();
      u_tile.u_mem.clear_errors();
      reg_expect(RegBankValid, 32'h3, tb_model_bank_valid(), "BANK_VALID after the failed wload");
      irq_expect_clear(1 << IrqCmdError, "CMD_ERROR after the failed wload");
      mon_cmd(OpCommit, 1, 0, 0, 0, 0, 0);
      cmd_run();
      reg_expect(RegStatus, 1 << StatusActiveBank, 0, "ACTIVE_BANK after the refused commit");
      mon_cmd(OpWload, 1, 0, ErrWloadSlots, WgtAddr[1], 0, 0, TblWgtA + 1);
      cmd_run();
      reg_expect(RegBankValid, 32'h3, tb_model_bank_valid(), "BANK_VALID after the reload");
    end

    // Status writes: the map runs although its status is lost, so its bin
    // is owned when another slot asks for it
    for (int k = 0; k < 2; k++) begin
      int slot = 1901 + 8 * k;
      int bin = 1700 + 8 * k;
      resp = (k == 0) ? RespSlvErr : RespDecErr;
      addr = RingBase + 32 * ring_prod;
      mon_cmd(OpMap, 0, slot, 21, bin, 8400, 1);
      pending[pending.size()-1].model_value = StPending;
      u_tile.u_mem.set_error_range(addr + 16, addr + 32, 1'b0, 1'b1, resp);
      cmd_run();
      mem_drain();
      u_tile.u_mem.clear_errors();
      reg_expect(RegRingErrAddr, 32'hFFFF_FFFF, addr, "RING_ERR_ADDR after a failed status write");
      irq_expect_clear(1 << IrqRingError, "RING_ERROR after a failed status write");
      mon_cmd(OpMap, 0, slot + 1, 22, bin, 8500, 1);
      cmd_run();
    end

    // mon block writes: DECERR, then OKAY, each window ended by the disable
    mon_mirror = 1'b1;
    for (int k = 0; k < 2; k++) begin
      addr = ErrMonAddr + 'h100 * k;
      expected = mon_push(MonFirstSlot, MonSub, 1, addr, 1'b0);
      cmd_run();
      if (expected == StOk) tbm_mon_arm(MonFirstSlot, MonSub, 1);
      reg_expect(RegMonStatus, 1 << MonBusyBit, 1 << MonBusyBit, "MON_BUSY while armed");
      if (k == 0) u_tile.u_mem.set_error_range(addr, addr + 96, 1'b0, 1'b1, RespDecErr);
      mon_enable(k, 1'b0);
      mon_lanes(ErrRunSteps, k);
      finish_run(ErrRunSteps);
      tbm_disable();
      wait_mon_idle(50_000, "mon ended by the disable");
      u_tile.u_mem.clear_errors();
      if (k == 0) begin
        mon_check_result(addr, "mon block write with DECERR", 1'b1);
        if (u_tile.u_mem.read32(addr) != 0) fail("the failed mon block reached memory");
      end else begin
        mon_check_result(addr, "mon block write with OKAY");
        if (tbm_mon_acc(0) == 0.0) fail("the model mon window holds no power");
        if (tbm_mon_samples() != ErrRunSteps) begin
          fail($sformatf("model mon window holds %0d samples, %0d steps ran", tbm_mon_samples(),
                         ErrRunSteps));
        end
      end
    end
    check_block_writes(AwIdMon, 2, MonBlockBeats, "mon blocks");

    // stats block writes after a clear: every count comes back
    for (int k = 0; k < 2; k++) begin
      resp = (k == 0) ? RespSlvErr : RespDecErr;
      addr = ErrStatsAddr + 'h100 * k;
      for (int i = 0; i < NumCounters; i++) reg_rd(RegCounter + 4 * i, held[i]);
      if (held[CntCmdRefused] == 0) fail("no refused command counted before the stats");
      u_tile.u_mem.set_error_range(addr, addr + 192, 1'b0, 1'b1, resp);
      void'(stats_push(addr, 1, 0, StBusError));
      cmd_run();
      u_tile.u_mem.clear_errors();
      irq_expect_clear(1 << IrqCmdError, "CMD_ERROR after the failed stats");
      for (int i = 0; i < NumCounters; i++) begin
        reg_rd(RegCounter + 4 * i, value);
        if (value != int'(tbm_stats_restore(int'(held[i]), 0))) begin
          fail($sformatf("counter %0d reads %0d after the failed stats, %0d before", i, value,
                         held[i]));
        end
      end
    end
    mon_check_counters();
  endtask

  task automatic run_buserr_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "buserr": `GDB_TB_TEST(test_buserr())
      default:  found = 1'b0;
    endcase
  endtask
