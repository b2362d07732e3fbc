// -----------------------------------------------------------------------------
// gdb_tests_scrub.svh : scrubber write-back races at the top
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  // The probes of gdb_cmd_scrub, gdb_bfm_tables and the table port of gdb_cmd
  // time the stimulus and count the races, and never give an expected value.
  // They are sampled at the falling edge, after the registers have settled.
  int scrub_sent_bank = -1;
  int scrub_sent_row = -1;
  int scrub_read_bank = -1;
  int scrub_read_row = -1;
  bit scrub_queue_valid = 1'b0;
  int scrub_queue_gap = -1;

  // Row under test: its first read, and the drops of its write-backs
  int watch_bank = -1;
  int watch_row = -1;
  longint watch_sent = -1;
  longint watch_read = -1;
  int watch_drops = 0;
  int watch_bfm_drops = 0;
  longint watch_drop_first = -1;
  int scrub_drops = 0;
  int scrub_bfm_drops = 0;

  // Command table writes to bank 1: the lead wload's slots and the row under test
  int lead_lo = -1;
  int lead_hi = -1;
  longint lead_first = -1;
  longint lead_last = -1;
  int race_lo = -1;
  int race_hi = -1;
  longint race_first = -1;

  // Beamformer table reads: idle runs between steps, and the first read of bank 1
  bit bfm_was_busy = 1'b0;
  longint bfm_free_start = -1;
  longint bfm_idle_last = -1;
  longint bfm_idle_prev = -1;
  longint bank1_busy = -1;
  longint bank1_free = -1;
  bit bfm_pos_valid = 1'b0;
  int bfm_pos_frame = -1;
  int bfm_pos_step = -1;

`ifndef GDB_NETLIST
  always @(negedge clk) begin
    if (rst_n) begin
      gdb_tbl_wr_t write;
      logic [1:0] busy;

      // scrubber requests and row reads
      if (u_tile.u_dut.u_cmd.u_scrub.req_q.valid) begin
        scrub_sent_bank = int'(u_tile.u_dut.u_cmd.u_scrub.req_q.bank);
        scrub_sent_row  = int'(u_tile.u_dut.u_cmd.u_scrub.req_q.addr);
        if (scrub_sent_bank == watch_bank && scrub_sent_row == watch_row && watch_sent < 0)
          watch_sent = cycle;
      end
      if (u_tile.u_dut.u_bfm.u_tables.scrub_read) begin
        scrub_read_bank = int'(u_tile.u_dut.u_bfm.u_tables.scrub_head.bank);
        scrub_read_row  = int'(u_tile.u_dut.u_bfm.u_tables.scrub_head.addr);
        if (scrub_read_bank == watch_bank && scrub_read_row == watch_row && watch_read < 0)
          watch_read = cycle;
      end
      scrub_queue_valid = u_tile.u_dut.u_bfm.u_tables.scrub_head_valid;
      scrub_queue_gap   = int'(u_tile.u_dut.u_bfm.u_tables.scrub_gap_q);

      // drop conditions of u_cov_scrub.cp_wb_drop_table_write and cp_wb_drop_bfm_read
      if (u_tile.u_dut.u_cmd.u_scrub.wb_drop ||
          (u_tile.u_dut.u_cmd.u_scrub.hold_q &&
           (u_tile.u_dut.u_cmd.u_scrub.pending_q & u_tile.u_dut.u_cmd.u_scrub.hit_now) != '0)) begin
        scrub_drops++;
        if (int'(u_tile.u_dut.u_cmd.u_scrub.row_bank_q) == watch_bank &&
            int'(u_tile.u_dut.u_cmd.u_scrub.row_addr_q) == watch_row) begin
          if (watch_drop_first < 0) watch_drop_first = cycle;
          watch_drops++;
        end
      end
      if (u_tile.u_dut.u_cmd.u_scrub.rsp_i.wb_dropped) begin
        scrub_bfm_drops++;
        if (int'(u_tile.u_dut.u_cmd.u_scrub.row_bank_q) == watch_bank &&
            int'(u_tile.u_dut.u_cmd.u_scrub.row_addr_q) == watch_row) begin
          if (watch_drop_first < 0) watch_drop_first = cycle;
          watch_bfm_drops++;
        end
      end

      // weight and map writes of the command to bank 1 on the table port
      write = u_tile.u_dut.u_cmd.tbl_o;
      if (write.valid && !u_tile.u_dut.u_cmd.scrub_req_o.wb && !write.sweep && write.bank &&
          (write.target == TblWgt || write.target == TblMap)) begin
        if (int'(write.addr) >= lead_lo && int'(write.addr) <= lead_hi) begin
          if (lead_first < 0) lead_first = cycle;
          lead_last = cycle;
        end
        if (int'(write.addr) >= race_lo && int'(write.addr) <= race_hi && race_first < 0)
          race_first = cycle;
      end

      // beamformer reads of either bank
      busy = u_tile.u_dut.u_bfm.u_tables.bfm_busy;
      if (busy != '0 && !bfm_was_busy && bfm_free_start >= 0) begin
        bfm_idle_prev = bfm_idle_last;
        bfm_idle_last = cycle - bfm_free_start;
        if (busy[1] && bank1_busy < 0) begin
          bank1_busy = cycle;
          bank1_free = bfm_free_start;
        end
      end
      if (busy == '0 && bfm_was_busy) bfm_free_start = cycle;
      bfm_was_busy  = (busy != '0);
      bfm_pos_valid = u_tile.u_dut.u_bfm.pos_o.valid;
      bfm_pos_frame = int'(u_tile.u_dut.u_bfm.pos_o.frame);
      bfm_pos_step  = int'(u_tile.u_dut.u_bfm.pos_o.step);
    end
  end
`endif

  // Watches row of bank from here on
  function automatic void scrub_watch(input int bank, input int row);
    watch_bank       = bank;
    watch_row        = row;
    watch_sent       = -1;
    watch_read       = -1;
    watch_drops      = 0;
    watch_bfm_drops  = 0;
    watch_drop_first = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Scrubber position
  // ---------------------------------------------------------------------------
  localparam int unsigned ScrubOn = 1;
  localparam int ScrubSlowGap = 63;

  function automatic int unsigned scrub_ctrl(input int gap);
    return ScrubOn | (int'(gap) << 8);
  endfunction

  task automatic scrub_wait_sent(input int bank, input int row, input longint t0);
    while (!(scrub_sent_bank == bank && scrub_sent_row >= row)) begin
      if (cycle - t0 > 400_000) begin
        fail($sformatf("scrubber did not request row %0d of bank %0d", row, bank));
        return;
      end
      @(posedge clk);
    end
    if (scrub_sent_row != row) begin
      fail($sformatf("scrubber requested row %0d of bank %0d, past row %0d", scrub_sent_row, bank,
                     row));
    end
  endtask

  // Stops the scrubber with row - 1 of bank as the last row read and gap left
  // to run behind it, so that row is read gap free cycles after the scrubber
  // is enabled again. The scrubber runs at GAP 0 to 16 rows before, then at
  // ScrubSlowGap, so that each register write lands between two requests.
  task automatic scrub_park(input int bank, input int row, input int gap);
    longint t0 = cycle;
    reg_wr(RegScrubCtrl, scrub_ctrl(0));
    while (!(scrub_sent_bank == bank && scrub_sent_row >= row - 40 &&
             scrub_sent_row <= row - 16)) begin
      if (cycle - t0 > 400_000) begin
        fail($sformatf("scrubber not near row %0d of bank %0d", row, bank));
        return;
      end
      @(posedge clk);
    end
    reg_wr(RegScrubCtrl, scrub_ctrl(ScrubSlowGap));
    scrub_wait_sent(bank, row - 2, t0);
    reg_wr(RegScrubCtrl, scrub_ctrl(gap));
    scrub_wait_sent(bank, row - 1, t0);
    reg_wr(RegScrubCtrl, 0);
    while (!(scrub_read_bank == bank && scrub_read_row == row - 1) && cycle - t0 < 400_000)
      @(posedge clk);
    repeat (8) @(posedge clk);
    if (scrub_sent_bank != bank || scrub_sent_row != row - 1 || scrub_read_row != row - 1 ||
        scrub_queue_valid || scrub_queue_gap != gap) begin
      fail($sformatf(
           "scrubber parked at request %0d, read %0d of bank %0d, queue %0d, gap %0d",
           scrub_sent_row,
           scrub_read_row,
           scrub_sent_bank,
           scrub_queue_valid,
           scrub_queue_gap
           ));
    end
    $display("[%0d] scrubber stopped after row %0d of bank %0d, gap %0d", cycle, row - 1, bank,
             gap);
  endtask

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  // Maps of both banks as in test-top-wgterr, slot 36 i for i below 64
  function automatic int scrub_map_gain(input int i, input int extra);
    return 16000 + 200 * i + extra;
  endfunction

  task automatic scrub_map(input int bank, input int slot, input int extra);
    int i = slot / 36;
    map_slot(bank, slot, (i * 53) % 256, (slot * 5) % NumTraffic, scrub_map_gain(i, extra));
  endtask

  // Map of slot to the next free bin of bank 1
  task automatic scrub_map_free(input int slot, input int extra, inout int bin);
    while (tb_model_bin_owner(1, bin) >= 0) bin++;
    map_slot(1, slot, (slot * 7 + extra) % 256, bin, 12000 + slot + extra);
    bin++;
  endtask

  task automatic scrub_setup();
`ifdef GDB_NETLIST
    fail("the scrub tests probe the scrubber of the RTL, which a netlist does not have");
`endif
    // Head of two, so that every slot's partial sum is compared at the
    // cascade output. The synthesis of a tail rounds away most of one bin.
    position = 0;
    chain_length = 2;
    hop = StepCycles / 32;
    is_tail = 1'b0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    tbm_init(position);
    adjust_clear();
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_weights(1, 1, 0);
    reg_wr(RegScrubCtrl, 0);
    for (int i = 0; i < 64; i++) begin
      scrub_map(0, i * 36, 0);
      scrub_map(1, i * 36, 0);
    end
    cmd_run();
    reg_wr(RegIrqEnable, 32'h7FF);
    reg_wr(RegScrubErrLog, 0);
  endtask

  // No uncorrectable word was injected
  task automatic scrub_expect_clean();
    int unsigned value;
    reg_expect(RegCounter + 4 * CntScrubDed, 32'hFFFF_FFFF, 0, "scrubber uncorrectable words");
    reg_expect(RegScrubErrLog, 32'h8000_0000, 0, "SCRUB_ERR_LOG");
    reg_rd(RegIrqStatus, value);
    if (value[IrqScrubDed]) fail("SCRUB_DED raised without an uncorrectable word");
  endtask

  // ---------------------------------------------------------------------------
  // scrub-table: wload and map to the row being scrubbed, in traffic
  // ---------------------------------------------------------------------------
  // A lead wload of eight slots of bank 1 runs first, and the scrubber waits
  // on its writes with the row under test at the head of its queue. The row
  // is read GAP free cycles after the lead's last write, and the command
  // under test writes it at a fixed distance after that write, which a
  // calibration on other rows measures. GAP sets the read to TableRaceLead
  // cycles before the command's first write to the row.
  localparam int ScrubMapRow = 400;
  localparam int ScrubWloadRow = 600;
  localparam int ScrubLeadRows = 4;
  localparam int MapRaceLead = 5;
  localparam int WloadRaceLead = 4;

  task automatic scrub_lead(input int row);
    cmd_push(OpWload, 1, 2 * row, 2 * ScrubLeadRows, WgtAddr[1] + 64 * 2 * row, 0, 0, TblWgtA + 1);
  endtask

  // A remap of the odd slot of row to a free bin and another sub-channel, or
  // a wload of its four rows from table 0
  task automatic scrub_race_cmd(input bit wload, input int row, inout int bin);
    if (wload) begin
      cmd_push(OpWload, 1, 2 * row, 2 * ScrubLeadRows, WgtAddr[0] + 64 * 2 * row, 0, 0, TblWgtA);
    end else begin
      scrub_map_free(2 * row + 1, 64, bin);
    end
  endtask

  function automatic void scrub_cmd_watch(input bit wload, input int lead_row, input int row);
    lead_lo    = 2 * lead_row;
    lead_hi    = 2 * (lead_row + ScrubLeadRows) - 1;
    lead_first = -1;
    lead_last  = -1;
    race_lo    = wload ? 2 * row : 2 * row + 1;
    race_hi    = 2 * row + 1;
    race_first = -1;
  endfunction

  // Distance from the lead's last write to the first write of the command
  // under test to row, with the scrubber stopped
  task automatic scrub_calibrate(input bit wload, input int lead_row, input int row, inout int bin,
                                 output longint distance);
    scrub_lead(lead_row);
    scrub_race_cmd(wload, row, bin);
    scrub_cmd_watch(wload, lead_row, row);
    cmd_run();
    distance = race_first - lead_last;
    $display("[%0d] calibration of the %s: lead writes %0d to %0d, row %0d written at %0d (%0d)",
             cycle, wload ? "wload" : "map", lead_first, lead_last, row, race_first, distance);
    if (lead_first < 0 || race_first < 0) fail("calibration saw no table write");
  endtask

  task automatic scrub_race(input bit wload, input int lead_row, input int row,
                            input longint distance, inout int bin);
    string what = wload ? "wload" : "map";
    int gap = int'(distance) - 2 - (wload ? WloadRaceLead : MapRaceLead);
    longint t0;
    if (gap < 0 || gap > 255) begin
      fail($sformatf("the %s writes %0d cycles after the lead, out of reach of GAP", what,
                     distance));
      return;
    end
    scrub_park(1, row, gap);
    scrub_lead(lead_row);
    scrub_race_cmd(wload, row, bin);
    scrub_cmd_watch(wload, lead_row, row);
    scrub_watch(1, row);
    srv(SrvRawWrite, RegRingProd, ring_prod);
    t0 = cycle;
    while (lead_first < 0 && cycle - t0 < 100_000) @(posedge clk);
    if (lead_first < 0) fail("no write of the lead wload");
    reg_wr(RegScrubCtrl, scrub_ctrl(gap));
    cmd_run();
    repeat (200) @(posedge clk);
    $display(
        "[%0d] %s race on row %0d: lead writes %0d to %0d, row requested %0d, read %0d, written %0d",
        cycle, what, row, lead_first, lead_last, watch_sent, watch_read, race_first);
    $display("[%0d] write %0d cycles after the read, %0d write-backs dropped for table writes",
             cycle, race_first - watch_read, watch_drops);
    if (watch_sent < 0 || watch_sent > lead_last) fail("scrubber released after the lead wload");
    if (watch_drops == 0) begin
      fail($sformatf("no write-back of row %0d was dropped for the %s", row, what));
    end
  endtask

  task automatic test_scrub_table();
    int injected = 0;
    int bin = 1024;
    int unsigned value;
    longint t0, map_distance, wload_distance;
    longint run_steps = 40;
    longint check_steps = 12;
    bit [NumCounters-1:0] skip = '0;
    watchdog = 2_000_000;
    u_tile.u_mem.set_backpressure(100);
    scrub_setup();

    // Single-bit errors: the odd map word of the map row, weight 0 of both
    // slots of the wload row. Every other slot the commands write is mapped
    // as well, so the traffic of bank 1 reads them.
    scrub_map_free(2 * (ScrubMapRow - 100) + 1, 0, bin);
    cmd_run();
    reg_wr(RegEccInject, EccMaps | EccFlipA | 19);
    scrub_map_free(2 * ScrubMapRow + 1, 0, bin);
    cmd_run();
    injected++;
    for (int pipe = 0; pipe < NumPipes; pipe++) begin
      reg_wr(RegEccInject, EccWeights | EccFlipA | (5 + pipe));
      wload_slot(1, 1, 2 * ScrubWloadRow + pipe);
      cmd_run();
      injected++;
    end
    reg_wr(RegEccInject, 0);
    scrub_map_free(2 * ScrubWloadRow, 0, bin);
    scrub_map_free(2 * ScrubWloadRow + 1, 0, bin);
    cmd_run();

    // stopped in bank 1 well before the rows, at the full rate without traffic
    t0 = cycle;
    reg_wr(RegScrubCtrl, scrub_ctrl(0));
    while (!(scrub_sent_bank == 1 && scrub_sent_row >= ScrubMapRow - 100 &&
             scrub_sent_row <= ScrubMapRow - 60) && cycle - t0 < 400_000)
      @(posedge clk);
    reg_wr(RegScrubCtrl, 0);
    if (cycle - t0 >= 400_000) fail("scrubber did not reach bank 1 before the traffic");

    enable_and_run(run_steps, 0);
    while (tb_steps_done() < 2) @(posedge clk);
    scrub_calibrate(1'b0, 200, ScrubMapRow - 100, bin, map_distance);
    scrub_calibrate(1'b1, 210, ScrubWloadRow - 280, bin, wload_distance);
    scrub_race(1'b0, 220, ScrubMapRow, map_distance, bin);
    scrub_race(1'b1, 240, ScrubWloadRow, wload_distance, bin);

    // visits again after the drops, on the rewritten rows
    reg_wr(RegScrubCtrl, scrub_ctrl(0));
    t0 = cycle;
    while (!(scrub_read_bank == 1 && scrub_read_row > ScrubWloadRow + 8) && cycle - t0 < 100_000)
      @(posedge clk);
    $display("[%0d] drops in all: %0d for table writes, %0d for beamformer reads", cycle,
             scrub_drops, scrub_bfm_drops);
    if (tb_steps_done() >= run_steps) fail("the races ran after the traffic had ended");
    finish_run(run_steps);

    // bank 1 carries the rewritten rows
    cmd_push(OpCommit, 1, 0, 0, 0, 0, 0);
    cmd_run();
    enable_and_run(check_steps, 1);
    finish_run(check_steps);

    // Every injected word was rewritten by a command, so the scrubber
    // corrected only those whose write-back came first
    reg_rd(RegCounter + 4 * CntScrubSec, value);
    $display("scrubber: %0d of %0d injected words corrected before their rewrite", value, injected);
    if (value > injected) fail($sformatf("%0d words corrected, %0d injected", value, injected));
    scrub_expect_clean();
    skip[CntScrubSec] = 1'b1;
    mon_check_counters(skip);
  endtask

  // ---------------------------------------------------------------------------
  // scrub-swap: standby write-back across the swap at a frame boundary
  // ---------------------------------------------------------------------------
  // Row 0 of bank 1 holds single-bit errors in its map word and weight 0 of
  // slot 0, and bank 1 is committed for frame 42. The scrubber waits with the
  // last row of bank 0 at the head of its queue while step 255 of frame 41
  // reads bank 0, reads it in the first idle cycle, and reads row 0 of bank 1
  // GAP free cycles later. GAP, from the idle run between two steps, puts that
  // read SwapRaceLead cycles before step 0 of frame 42 reads bank 1, so both
  // write-backs would meet the beamformer and are dropped. The row is visited
  // again in the next idle run and each word corrected once.
  localparam int SwapRaceLead = 3;

  task automatic test_scrub_swap();
    int unsigned frame = 42;
    int injected = 2;
    int gap, st;
    longint steps = StepsPerFrame + 12;
    longint idle, t0;
    int unsigned value;
    bit [NumCounters-1:0] skip = '0;
    watchdog = 2_000_000;
    scrub_setup();
    reg_wr(RegEccInject, EccMaps | EccFlipA | 7);
    scrub_map(1, 0, 0);
    cmd_run();
    reg_wr(RegEccInject, EccWeights | EccFlipA | 11);
    wload_slot(1, 1, 0);
    cmd_run();
    reg_wr(RegEccInject, 0);
    scrub_park(0, NumBeats - 1, 0);

    commit_enable(steps, frame - 1);
    commit_exec(1, frame, 100, 300, 1'b0, st);
    if (st != StOk) fail($sformatf("commit of bank 1 answered %h", st));

    // released while step 255 reads bank 0
    t0 = cycle;
    while (!(bfm_pos_valid && bfm_pos_frame == int'(frame - 1) && bfm_pos_step == 255) &&
           cycle - t0 < 400_000)
      @(posedge clk);
    repeat (100) @(posedge clk);
    idle = bfm_idle_last;
    if (idle != bfm_idle_prev) begin
      fail($sformatf("idle runs of %0d and %0d cycles before step 255", bfm_idle_prev, idle));
    end
    gap = int'(idle) - 1 - SwapRaceLead;
    scrub_watch(1, 0);
    bank1_busy = -1;
    $display("[%0d] idle run %0d cycles, scrubber released with GAP %0d", cycle, idle, gap);
    reg_wr(RegScrubCtrl, scrub_ctrl(gap));
    while (bank1_busy < 0 || cycle < bank1_busy + 100) @(posedge clk);
    reg_wr(RegScrubCtrl, scrub_ctrl(0));
    $display("[%0d] bank 0 idle from %0d, row 0 of bank 1 read at %0d, bank 1 read from %0d",
             cycle, bank1_free, watch_read, bank1_busy);
    $display("[%0d] %0d write-backs of row 0 dropped for beamformer reads, first at %0d", cycle,
             watch_bfm_drops, watch_drop_first);
    if (watch_read < 0 || watch_read >= bank1_busy || watch_read < bank1_busy - 6) begin
      fail($sformatf("row 0 of bank 1 read at %0d, not within 6 cycles before the swap at %0d",
                     watch_read, bank1_busy));
    end
    if (watch_bfm_drops == 0) fail("no write-back of row 0 was dropped at the swap");
    finish_run(steps);
    expect_commit_regs("after the run");

    // every injected word corrected once, on the visit after the drop
    t0 = cycle;
    forever begin
      reg_rd(RegCounter + 4 * CntScrubSec, value);
      if (value >= injected || cycle - t0 > 100_000) break;
      repeat (500) @(posedge clk);
    end
    repeat (5000) @(posedge clk);
    reg_expect(RegCounter + 4 * CntScrubSec, 32'hFFFF_FFFF, injected,
               "words corrected by the scrubber");
    $display("drops in all: %0d for table writes, %0d for beamformer reads", scrub_drops,
             scrub_bfm_drops);
    if (scrub_drops != 0) fail("a write-back was dropped for a table write without one");
    scrub_expect_clean();

    // The chip's read paths count an error until the scrubber has rewritten
    // its word, at least in step 0 of frame 42, the model at every step
    foreach (skip[i]) begin
      if (i == CntWgtSec || i == CntMapSec) begin
        reg_rd(RegCounter + 4 * i, value);
        if (value == 0 || longint'(value) > tb_model_counter(i)) begin
          fail($sformatf("counter %0d reads %0d, not within 1 and the %0d reads of the model", i,
                         value, tb_model_counter(i)));
        end
        skip[i] = 1'b1;
      end
    end
    skip[CntScrubSec] = 1'b1;
    mon_check_counters(skip);
  endtask

  task automatic run_scrub_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "scrub-table": `GDB_TB_TEST(test_scrub_table())
      "scrub-swap": `GDB_TB_TEST(test_scrub_swap())
      default: found = 1'b0;
    endcase
  endtask
