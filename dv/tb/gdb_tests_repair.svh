// -----------------------------------------------------------------------------
// gdb_tests_repair.svh : chain offset, weight injection, shadow repair
// -----------------------------------------------------------------------------

  localparam int unsigned ScrubKindShadow = 2;

  // ---------------------------------------------------------------------------
  // Port probes
  // ---------------------------------------------------------------------------
  // Cycles of the last table beat taken on the memory port (ARID 1) and of
  // the ECC_INJECT write on the control port, both at the rising edge
  longint table_last_cycle = -1;
  longint inject_aw_cycle = -1;
  longint inject_w_cycle = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_tile.axi_rvalid && u_tile.axi_rready && u_tile.axi_rlast && u_tile.axi_rid == 1)
        table_last_cycle = cycle;
      if (u_tile.axil_awvalid && u_tile.axil_awready && u_tile.axil_awaddr == RegEccInject)
        inject_aw_cycle = cycle;
      if (u_tile.axil_wvalid && u_tile.axil_wready && u_tile.axil_awaddr == RegEccInject)
        inject_w_cycle = cycle;
    end
  end

  // Status the model gives the last pushed descriptor, against the documents
  function automatic void repair_expect_model(input int unsigned status, input string what);
    if (pending.size() == 0 || pending[pending.size()-1].model_value[7:0] != status[7:0]) begin
      fail($sformatf("%s: the model gives status %h, the documents %h", what,
                     pending.size() == 0 ? 0 : pending[pending.size()-1].model_value[7:0],
                     status));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // hop: HOP_LATENCY read back and the cascade offset bound
  // ---------------------------------------------------------------------------
  task automatic repair_chain(input int unsigned hop_value, input int unsigned status,
                              input string what);
    reg_wr(RegHopLatency, hop_value);
    reg_expect(RegHopLatency, 32'hFFFF_FFFF, tb_model_hop_latency(), {what, ": HOP_LATENCY"});
    cmd_push(OpChain, 1, 2, 2, 0, 0, 0);
    repair_expect_model(status, what);
    cmd_run();
    reg_expect(RegChain, 32'h01FF_03FF, tb_model_chain(), {what, ": CHAIN"});
  endtask

  task automatic test_repair_hop();
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    repair_chain('h100, ('h100 > MaxOffset) ? StBadField : StOk, "HOP_LATENCY 0x100");
    repair_chain(MaxOffset, StOk, "HOP_LATENCY at the bound");
    repair_chain(MaxOffset + 1, StBadField, "HOP_LATENCY past the bound");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // wgt-inject: ECC_INJECT written while a wload passes unstored elements
  // ---------------------------------------------------------------------------
  // Each point holds the last table beat of a one-slot wload (elements 12 to
  // 15) in the memory, releases it and writes ECC_INJECT [20] with both flips
  // at the given distance from the cycle that beat is taken. The next wload
  // of another slot must take the injection in its element 0.
  localparam int InjectFirst = 3;
  localparam int InjectLast = 14;
  localparam int InjectCalibrate = 20;
  localparam int InjectPoints = InjectLast - InjectFirst + 2;
  localparam int InjectHold = 20;
  localparam int InjectSteps = 8;

  function automatic int inject_slot(input int point, input bit stored);
    return 20 + 24 * point + (stored ? 10 : 0);
  endfunction

  function automatic int unsigned inject_value(input int point);
    return EccWeights | EccFlipA | EccFlipB | ((17 + point) << 8) | (2 + point);
  endfunction

  task automatic inject_wait_status(input int unsigned index, input string what);
    longint t0 = cycle;
    int unsigned addr = RingBase + 32 * index + 28;
    while (u_tile.u_mem.read32(addr) == 0 && cycle - t0 < 20_000) @(posedge clk);
    if (u_tile.u_mem.read32(addr) == 0) fail({what, ": no status written back"});
  endtask

  // Returns the measured distance from the last table beat to the write
  task automatic inject_point(input int point, input int lead, output longint distance);
    int slot = inject_slot(point, 1'b0);
    int unsigned index = ring_prod;
    int unsigned value = inject_value(point);
    string what = $sformatf("point %0d", point);
    logic [1:0] resp;
    longint t0;

    u_tile.u_mem.hold_read_addr = WgtAddr[0] + 64 * slot + 48;
    u_tile.u_mem.hold_read_cycles = 0;
    u_tile.u_mem.hold_read = 1'b1;
    wload_slot(0, 0, slot);
    srv(SrvRawWrite, RegRingProd, ring_prod);
    t0 = cycle;
    while (u_tile.u_mem.hold_read_cycles == 0 && cycle - t0 < 20_000) @(posedge clk);
    if (u_tile.u_mem.hold_read_cycles == 0) fail({what, ": the last table beat was not held"});
    repeat (InjectHold) @(posedge clk);

    // release, then the write at lead falling edges after it
    @(negedge clk);
    u_tile.u_mem.hold_read = 1'b0;
    repeat (lead) @(negedge clk);
    u_tile.u_drv.write(12'(RegEccInject), value, resp);
    if (resp != 2'b00) fail({what, ": ECC_INJECT write refused"});
    tb_model_reg(RegEccInject, value);
    inject_wait_status(index, what);
    cmd_run();
    distance = (inject_aw_cycle > inject_w_cycle ? inject_aw_cycle : inject_w_cycle) -
        table_last_cycle;
    $display("[%0d] %s: slot %0d, ECC_INJECT written %0d cycles after the last table beat",
             cycle, what, slot, distance);
    reg_expect(RegEccInject, 32'hFFFF_FFFF, tb_model_ecc_inject(),
               {what, ": ECC_INJECT after the wload"});

    // the next stored word takes it
    wload_slot(0, 0, inject_slot(point, 1'b1));
    cmd_run();
    reg_expect(RegEccInject, 32'hFFFF_FFFF, tb_model_ecc_inject(),
               {what, ": ECC_INJECT after the next wload"});
    if (tb_model_code_status(0, 0, inject_slot(point, 1'b1), 0) != 2) begin
      fail({what, ": the model holds no uncorrectable weight"});
    end
  endtask

  task automatic test_repair_wgt_inject();
    int lead;
    longint distance;
    int unsigned value;
    int log_slot, log_elem;
    position = 0;
    chain_length = 1;
    is_tail = 1'b1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    reg_wr(RegScrubCtrl, 0);
    reg_wr(RegIrqEnable, 1 << IrqWgtDed);
    for (int p = 0; p < InjectPoints; p++) begin
      for (int stored = 0; stored < 2; stored++) begin
        int slot = inject_slot(p, stored[0]);
        map_slot(0, slot, (slot * 7) % UserK, slot, 12000 + 300 * p);
      end
    end
    cmd_run();

    // calibration point well after the last word, then the sweep
    u_tile.u_mem.set_backpressure(100);
    inject_point(InjectPoints - 1, InjectCalibrate, distance);
    lead = 2 * InjectCalibrate - int'(distance);
    for (int d = InjectFirst; d <= InjectLast; d++) begin
      inject_point(d - InjectFirst, lead + d - InjectCalibrate, distance);
      if (distance != longint'(d)) begin
        fail($sformatf("ECC_INJECT written %0d cycles after the last table beat, %0d aimed at",
                       distance, d));
      end
    end
    u_tile.u_mem.set_backpressure(80);

    // the beamformer reads every injected word at every step
    enable_and_run(InjectSteps, 0);
    finish_run(InjectSteps);
    reg_expect(RegIrqStatus, 1 << IrqWgtDed, 1 << IrqWgtDed, "WGT_DED");
    reg_rd(RegWgtErrLog, value);
    log_slot = int'(value[11:0]);
    log_elem = int'(value[15:12]);
    if (!value[31] || value[16] || log_elem >= NumElem ||
        tb_model_code_status(0, 0, log_slot, log_elem) != 2) begin
      fail($sformatf("WGT_ERR_LOG reads %h, no uncorrectable weight of the model", value));
    end
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // shadow-repair: uncorrectable slot shadow word, rebuilt by the scrubber
  // ---------------------------------------------------------------------------
  localparam int RepairSlot = 1230;
  localparam int RepairOther = 1231;
  localparam int RepairBin = 1511;
  localparam int RepairBank = 1;

  // A sweep of both banks of tables and shadow takes 14,939 cycles at GAP 0
  // with traffic (Goderich-DBF interface, section 2.4). The word is rebuilt
  // at the next visit of its slot's row, within one table sweep, so three
  // sweeps bound the wait with a margin.
  localparam int RepairSweep = 14_939;
  localparam int RepairBound = 3 * RepairSweep;

  task automatic repair_map(input int slot, input bit valid, input int unsigned status,
                            input string what);
    cmd_push(OpMap, RepairBank, slot, 12, RepairBin, 20000, 32'(valid));
    repair_expect_model(status, what);
    cmd_run();
  endtask

  task automatic test_repair_shadow();
    int unsigned value;
    int unsigned log_expected;
    longint t0;
    bit [NumCounters-1:0] skip = '0;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    reg_wr(RegScrubCtrl, 0);
    reg_wr(RegIrqEnable, 1 << IrqScrubDed);
    reg_wr(RegScrubErrLog, 0);

    // a shadow word with two bits flipped
    repair_map(RepairSlot, 1'b1, StOk, "first map");
    reg_wr(RegEccInject, EccShadow | EccFlipA | EccFlipB | (20 << 8) | 4);
    repair_map(RepairSlot, 1'b1, StOk, "map with the injection");
    reg_expect(RegEccInject, 32'hFFFF_FFFF, tb_model_ecc_inject(), "ECC_INJECT after the map");
    if (tb_model_code_status(2, RepairBank, RepairSlot, 0) != 2 ||
        tb_model_code_status(1, RepairBank, RepairSlot, 0) != 0) begin
      fail("the model holds no uncorrectable shadow word beside a clean map word");
    end

    // before the scrubber has seen it
    repair_map(RepairSlot, 1'b0, StShadowEcc, "valid clear before the scrubber");
    repair_map(RepairOther, 1'b1, StBinOwned, "other slot before the scrubber");

    // found by the scrubber
    reg_wr(RegScrubCtrl, scrub_ctrl(0));
    t0 = cycle;
    while (!irq && cycle - t0 < 200_000) @(posedge clk);
    if (!irq) fail("the scrubber did not report the shadow word");
    $display("[%0d] SCRUB_DED after %0d cycles", cycle, cycle - t0);
    log_expected = 32'h8000_0000 | (ScrubKindShadow << 17) | (RepairBank << 16) | RepairSlot;
    reg_expect(RegIrqStatus, 1 << IrqScrubDed, 1 << IrqScrubDed, "SCRUB_DED");
    reg_expect(RegScrubErrLog, 32'hFFFF_FFFF, log_expected, "SCRUB_ERR_LOG");
    reg_expect(RegCounter + 4 * CntScrubDed, 32'hFFFF_FFFF, 1, "counter 45 at the report");

    // rebuilt from the map word and counted once in counter 44
    t0 = cycle;
    forever begin
      reg_rd(RegCounter + 4 * CntScrubSec, value);
      if (value != 0 || cycle - t0 > RepairBound) break;
      repeat (100) @(posedge clk);
    end
    if (value == 0) fail("the scrubber did not rebuild the shadow word");
    else $display("[%0d] shadow word rebuilt within %0d cycles of SCRUB_DED", cycle, cycle - t0);
    if (tb_model_shadow_rebuild(RepairBank, RepairSlot) != 1) begin
      fail("the model did not rebuild the shadow word");
    end

    // clean at the later visits
    repeat (RepairSweep) @(posedge clk);
    reg_expect(RegCounter + 4 * CntScrubSec, 32'hFFFF_FFFF, 1, "counter 44 after the rebuild");
    reg_expect(RegCounter + 4 * CntScrubDed, 32'hFFFF_FFFF, 1, "counter 45 after the rebuild");
    reg_expect(RegScrubErrLog, 32'hFFFF_FFFF, log_expected, "SCRUB_ERR_LOG after the rebuild");
    reg_wr(RegScrubCtrl, 0);

    // the slot and its bin back in service
    repair_map(RepairSlot, 1'b0, StOk, "valid clear after the rebuild");
    repair_map(RepairOther, 1'b1, StOk, "other slot to the bin after the rebuild");
    if (tb_model_bin_owner(RepairBank, RepairBin) != RepairOther) begin
      fail("the model did not move the bin");
    end
    skip[CntScrubSec] = 1'b1;
    skip[CntScrubDed] = 1'b1;
    check_counters(skip);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_repair_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hop":           `GDB_TB_TEST(test_repair_hop())
      "wgt-inject":    `GDB_TB_TEST(test_repair_wgt_inject())
      "shadow-repair": `GDB_TB_TEST(test_repair_shadow())
      default:         found = 1'b0;
    endcase
  endtask
