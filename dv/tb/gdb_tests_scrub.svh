// -----------------------------------------------------------------------------
// gdb_tests_scrub.svh : scrubber write-back races at the top
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Scrubber position
  // ---------------------------------------------------------------------------
  // The probes only time the stimulus and count the races. Sampled at the
  // falling edge, after the scrubber's registers have settled.
  int scrub_bank = -1;
  int scrub_row = -1;
  longint scrub_visit_cycle = 0;
  longint scrub_visits = 0;
  int scrub_recent_bank[4] = '{-1, -1, -1, -1};
  int scrub_recent_row[4] = '{-1, -1, -1, -1};
  int race_bank = -1;
  int race_lo = 0;
  int race_hi = -1;
  bit race_window = 1'b0;
  int race_drops = 0;
  int race_reads = 0;
  int race_bfm_drops = 0;
  int scrub_drops = 0;
  int scrub_bfm_drops = 0;
  longint race_first = -1;

  // A write-back may still be pending when the next rows are read, so a
  // drop is counted for the race when one of the last four rows read lies
  // in the rows under test, or while race_window is set, when every table
  // write of the bank goes to those rows.
  function automatic bit scrub_recent_in_race();
    for (int k = 0; k < 4; k++) begin
      if (scrub_recent_bank[k] == race_bank && scrub_recent_row[k] >= race_lo &&
          scrub_recent_row[k] <= race_hi)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The scrubber's row is probed from the RTL, so a netlist build leaves the
  // probe out and the scrub tests fail in their setup. The two drop
  // conditions are those of the cover points u_cov_scrub.cp_wb_drop_table_write
  // and cp_wb_drop_bfm_read.
`ifndef GDB_NETLIST
  always @(negedge clk) begin
    if (rst_n) begin
      if (u_tile.u_dut.u_cmd.u_scrub.wb_drop ||
          (u_tile.u_dut.u_cmd.u_scrub.hold_q &&
           (u_tile.u_dut.u_cmd.u_scrub.pending_q & u_tile.u_dut.u_cmd.u_scrub.hit_now) != '0)) begin
        scrub_drops++;
        if (race_window || scrub_recent_in_race()) begin
          if (race_drops == 0) race_first = cycle;
          race_drops++;
        end
      end
      if (u_tile.u_dut.u_cmd.u_scrub.rsp_i.wb_dropped) begin
        scrub_bfm_drops++;
        if (scrub_recent_in_race()) begin
          if (race_bfm_drops == 0) race_first = cycle;
          race_bfm_drops++;
        end
      end
      if (u_tile.u_dut.u_cmd.u_scrub.row_valid_q &&
          (int'(u_tile.u_dut.u_cmd.u_scrub.row_bank_q) != scrub_bank ||
           int'(u_tile.u_dut.u_cmd.u_scrub.row_addr_q) != scrub_row)) begin
        scrub_bank = int'(u_tile.u_dut.u_cmd.u_scrub.row_bank_q);
        scrub_row = int'(u_tile.u_dut.u_cmd.u_scrub.row_addr_q);
        scrub_visit_cycle = cycle;
        scrub_visits++;
        for (int k = 3; k > 0; k--) begin
          scrub_recent_bank[k] = scrub_recent_bank[k-1];
          scrub_recent_row[k]  = scrub_recent_row[k-1];
        end
        scrub_recent_bank[0] = scrub_bank;
        scrub_recent_row[0]  = scrub_row;
        if (race_window && scrub_bank == race_bank && scrub_row >= race_lo && scrub_row <= race_hi)
          race_reads++;
      end
    end
  end
`endif

  localparam int unsigned ScrubOn = 1;
  localparam int unsigned ScrubSlow = 1 | (255 << 8);
  localparam int ScrubLead = 64;

  // Runs the scrubber at its highest rate up to ScrubLead rows before row
  // first of bank, then slows it and stops it after its next visit. Returns
  // the row it stopped at and its rate in cycles per row of that bank.
  task automatic scrub_park(input int bank, input int first, output int parked, output int rate);
    longint t0 = cycle;
    longint t_first = -1;
    longint n_first = 0;
    longint seen;
    longint n_start = scrub_visits;
    reg_wr(RegScrubCtrl, ScrubOn);
    while (!(scrub_bank == bank && scrub_row >= first - ScrubLead && scrub_row < first &&
             scrub_visits > n_start)) begin
      if (scrub_bank == bank && scrub_visits > n_start && t_first < 0) begin
        t_first = scrub_visit_cycle;
        n_first = scrub_visits;
      end
      if (cycle - t0 > 1_000_000) begin
        fail($sformatf(
             "scrubber not at row %0d of bank %0d after %0d cycles",
             first - ScrubLead,
             bank,
             cycle - t0
             ));
        break;
      end
      @(posedge clk);
    end
    rate = 3;
    if (t_first >= 0 && scrub_visits > n_first + 4) begin
      rate = int'((scrub_visit_cycle - t_first) / (scrub_visits - n_first));
    end
    reg_wr(RegScrubCtrl, ScrubSlow);
    seen = scrub_visits;
    while (scrub_visits == seen && cycle - t0 < 1_100_000) @(posedge clk);
    reg_wr(RegScrubCtrl, 0);
    parked = scrub_row;
    $display("[%0d] scrubber stopped at bank %0d row %0d, %0d cycles per row", cycle, scrub_bank,
             parked, rate);
    if (scrub_bank != bank || parked >= first) begin
      fail($sformatf(
           "scrubber stopped at bank %0d row %0d, past row %0d of bank %0d",
           scrub_bank,
           parked,
           first,
           bank
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  // Maps of both banks as in test-top-wgterr, slot 36 i for i below 64
  function automatic int scrub_map_gain(input int i, input int extra);
    return 16000 + 200 * i + extra;
  endfunction

  task automatic scrub_map(input int bank, input int slot, input int extra);
    int i = slot / 36;
    map_slot(bank, slot, (i * 53) % 256, (slot * 5) % NumTraffic, scrub_map_gain(i, extra));
  endtask

  // One single-bit weight error in every row from first to last of bank 1,
  // alternating pipes, and one single-bit map error in every mapped slot of
  // those rows. The data stays that of table 1. Returns the number of words.
  task automatic scrub_faults(input int first, input int last, output int words);
    words = 0;
    reg_wr(RegScrubCtrl, 0);
    for (int row = first; row <= last; row++) begin
      reg_wr(RegEccInject, EccWeights | EccFlipA | (row % 39));
      wload_slot(1, 1, 2 * row + row % 2);
      cmd_run();
      words++;
    end
    for (int slot = 2 * first; slot <= 2 * last + 1; slot++) begin
      if (slot % 36 == 0 && slot / 36 < 64) begin
        reg_wr(RegEccInject, EccMaps | EccFlipA | (slot % 43));
        scrub_map(1, slot, 0);
        cmd_run();
        words++;
      end
    end
    reg_wr(RegEccInject, 0);
  endtask

  task automatic scrub_setup();
`ifdef GDB_NETLIST
    fail("the scrub tests probe the scrubber row of the RTL, which a netlist does not have");
`endif
    position = 0;
    chain_length = 1;
    hop = 0;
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
  // scrub-table: wload and map to the rows being scrubbed, in traffic
  // ---------------------------------------------------------------------------
  // Bank 0 carries traffic. Every slot of the rows under test is mapped in
  // bank 1, so the traffic after the commit reads every word of those rows.
  // In each attempt the rows get single-bit errors, one in the first weight
  // word of the first row. The scrubber is parked just before them,
  // and a wload from table 0 (other data) and maps with other gains rewrite
  // them. The wload writes one word per cycle once its data flows, so a
  // write-back of the first row that is still waiting when the wload starts
  // meets the write of its word. The scrubber is released so that it reads
  // the first row at a distance from the wload's first read data that the
  // attempts step through, from the release-to-read latency that the first
  // attempt measures.
  localparam int ScrubRaceRows = 8;

  longint scrub_first_read = -1;
  longint scrub_first_data = -1;
  int scrub_watch_row = -1;

  always @(negedge clk) begin
    if (rst_n && scrub_watch_row >= 0) begin
      if (scrub_first_read < 0 && scrub_bank == 1 && scrub_row == scrub_watch_row)
        scrub_first_read = cycle;
      if (scrub_first_data < 0 && u_tile.axi_rvalid && u_tile.axi_rready && u_tile.axi_rid == 1)
        scrub_first_data = cycle;
    end
  end

  task automatic scrub_map_rows(input int first, input int rows, inout int bin);
    for (int slot = 2 * first; slot < 2 * (first + rows); slot++) begin
      if (slot % 36 == 0 && slot / 36 < 64) continue;
      while (tb_model_bin_owner(1, bin) >= 0) bin++;
      map_slot(1, slot, (slot * 7) % 256, bin, 12000 + slot);
      bin++;
    end
  endtask

  // Runs the scrubber up to row first - 2 of bank and stops it there. The stop
  // can take effect one visit late, so the scrubber rests on row first - 2 or
  // first - 1, and the first attempt's latency covers the difference.
  task automatic scrub_park_at(input int bank, input int first);
    longint t0 = cycle;
    reg_wr(RegScrubCtrl, ScrubOn);
    while (!(scrub_bank == bank && scrub_row >= first - 24 && scrub_row < first - 2) &&
           cycle - t0 < 1_000_000)
      @(posedge clk);
    reg_wr(RegScrubCtrl, ScrubSlow);
    while (!(scrub_bank == bank && scrub_row >= first - 2) && cycle - t0 < 1_100_000)
      @(posedge clk);
    reg_wr(RegScrubCtrl, 0);
    repeat (300) @(posedge clk);
    if (scrub_bank != bank || scrub_row >= first || scrub_row < first - 2) begin
      fail($sformatf(
           "scrubber stopped at bank %0d row %0d, not on row %0d or %0d of bank %0d",
           scrub_bank,
           scrub_row,
           first - 2,
           first - 1,
           bank
           ));
    end
  endtask

  task automatic test_scrub_table();
    int attempts = 8;
    int distance[8] = '{-80, -4, -2, 0, 2, 4, 6, 8};
    int injected = 0;
    int words;
    int bin = 1024;
    int latency = -1;
    int unsigned value, corrected;
    longint t0, release_at, ar_at;
    longint run_steps = 250;
    longint check_steps = 12;
    bit [NumCounters-1:0] skip = '0;
    watchdog = 6_000_000;
    scrub_setup();
    for (int a = 0; a < attempts; a++) scrub_map_rows(320 + 16 * a, ScrubRaceRows, bin);
    cmd_run();
    enable_and_run(run_steps, 0);
    for (int a = 0; a < attempts && race_drops == 0; a++) begin
      int first = 320 + 16 * a;
      int unsigned data_addr = WgtAddr[0] + 64 * 2 * first;
      scrub_faults(first, first + ScrubRaceRows - 1, words);
      injected += words;
      race_bank = 1;
      race_lo   = first;
      race_hi   = first + ScrubRaceRows - 1;
      scrub_park_at(1, first);
      reg_rd(RegCounter + 4 * CntScrubSec, corrected);

      // new data for the rows
      cmd_push(OpWload, 1, 2 * first, 2 * ScrubRaceRows, data_addr, 0, 0, TblWgtA);
      for (int slot = 2 * first; slot < 2 * (first + ScrubRaceRows); slot++) begin
        if (slot % 36 == 0 && slot / 36 < 64) scrub_map(1, slot, 1000);
      end
      scrub_first_read = -1;
      scrub_first_data = -1;
      scrub_watch_row = first;
      race_window = 1'b1;
      srv(SrvRawWrite, RegRingProd, ring_prod);
      t0 = cycle;
      do begin
        @(negedge clk);
      end while (!(u_tile.axi_arvalid && u_tile.axi_arready &&
                   int'(u_tile.axi_araddr) == int'(data_addr)) && cycle - t0 < 100_000);
      if (cycle - t0 >= 100_000) fail("no read of the wload's data");
      ar_at = cycle;
      scrub_first_data = -1;
      release_at = ar_at + longint'(MemLatency + distance[a]) - (latency < 0 ? 0 : latency);
      while (cycle < release_at) @(posedge clk);
      release_at = cycle;
      reg_wr(RegScrubCtrl, ScrubOn);
      cmd_run();
      race_window = 1'b0;
      scrub_watch_row = -1;
      if (latency < 0 && scrub_first_read >= 0) latency = int'(scrub_first_read - release_at);
      reg_rd(RegCounter + 4 * CntScrubSec, value);
      $display(
          "[%0d] attempt %0d: row %0d read %0d cycles after the release, %0d after the first data",
          cycle, a, first, scrub_first_read - release_at, scrub_first_read - scrub_first_data);
      $display(
          "[%0d] %0d write-backs dropped for table writes to rows %0d to %0d, %0d reads of them",
          cycle, race_drops, race_lo, race_hi, race_reads);
      $display("[%0d] %0d drops in all, %0d words corrected in the attempt", cycle, scrub_drops,
               value - corrected);
    end
    if (tb_steps_done() >= run_steps) fail("the races ran after the traffic had ended");
    finish_run(run_steps);
    if (race_drops == 0) fail("no write-back was dropped for a table write to its row");
    else $display("write-backs dropped: %0d, first at cycle %0d", race_drops, race_first);

    // bank 1 carries the table writes
    cmd_push(OpCommit, 1, 0, 0, 0, 0, 0);
    cmd_run();
    enable_and_run(check_steps, 1);
    finish_run(check_steps);
    reg_rd(RegCounter + 4 * CntScrubSec, value);
    $display("scrubber: %0d of %0d injected words corrected before their rewrite", value, injected);
    if (value > injected) fail($sformatf("%0d words corrected, %0d injected", value, injected));
    scrub_expect_clean();
    skip[CntScrubSec] = 1'b1;
    mon_check_counters(skip);
  endtask

  // ---------------------------------------------------------------------------
  // scrub-swap: standby write-backs across the swap at a frame boundary
  // ---------------------------------------------------------------------------
  // Rows of bank 1 get single-bit errors. Bank 1 is committed for frame 42,
  // and the scrubber is stopped before those rows and released so that it
  // works on them when bank 1 becomes active. Write-backs that meet the
  // beamformer are dropped and the words are found on the next pass, so
  // every injected word is corrected exactly once.
  task automatic test_scrub_swap();
    int unsigned frame = 42;
    int first = 300;
    int rows = 96;
    int injected, parked, rate, st;
    int swap_drops = 0;
    longint steps = StepsPerFrame + 12;
    longint swap_at, release_at, t0;
    int unsigned value;
    bit [NumCounters-1:0] skip = '0;
    watchdog = 4_000_000;
    scrub_setup();
    scrub_faults(first, first + rows - 1, injected);
    race_bank = 1;
    race_lo   = first;
    race_hi   = first + rows - 1;
    commit_enable(steps, frame - 1);
    commit_exec(1, frame, 100, 300, 1'b0, st);
    if (st != StOk) fail($sformatf("commit of bank 1 answered %h", st));
    while (tb_steps_done() < 200) @(posedge clk);
    scrub_park(1, first, parked, rate);

    // the scrubber reaches a quarter into the rows as the beamformer starts
    // step 0 of the frame
    while (tb_steps_done() <= StepsPerFrame) @(posedge clk);
    swap_at = step_out(StepsPerFrame) - BfmLead / 2;
    release_at = swap_at - 20 - longint'((first + rows / 4 - parked) * rate);
    $display("[%0d] swap expected at %0d, scrubber released at %0d", cycle, swap_at, release_at);
    if (cycle > release_at) fail("too late to release the scrubber before the swap");
    fork
      begin
        while (cycle < swap_at - BfmLead) @(posedge clk);
        swap_drops = race_bfm_drops;
        while (cycle < swap_at + StepCycles) @(posedge clk);
        swap_drops = race_bfm_drops - swap_drops;
      end
    join_none
    while (cycle < release_at) @(posedge clk);
    reg_wr(RegScrubCtrl, ScrubOn);
    finish_run(steps);
    expect_commit_regs("after the run");
    $display(
        "write-backs dropped: %0d by beamformer reads of bank 1 (%0d in all), %0d by table writes",
        race_bfm_drops, scrub_bfm_drops, scrub_drops);
    if (race_bfm_drops == 0) fail("no write-back of bank 1 was dropped across the swap");
    else
      $display(
          "%0d of them in the first step of bank 1, first at cycle %0d", swap_drops, race_first
      );

    // every injected word corrected once, on the next pass for the dropped
    t0 = cycle;
    forever begin
      reg_rd(RegCounter + 4 * CntScrubSec, value);
      if (value >= injected || cycle - t0 > 1_000_000) break;
      repeat (2000) @(posedge clk);
    end
    repeat (40_000) @(posedge clk);
    reg_expect(RegCounter + 4 * CntScrubSec, 32'hFFFF_FFFF, injected,
               "words corrected by the scrubber");
    scrub_expect_clean();

    // The chip's read paths count an error only until the scrubber has
    // rewritten its word, the model at every step.
    foreach (skip[i]) begin
      if (i == CntWgtSec || i == CntMapSec || i == CntShadowSec) begin
        reg_rd(RegCounter + 4 * i, value);
        if (longint'(value) > tb_model_counter(i)) begin
          fail($sformatf(
               "counter %0d reads %0d, more than the %0d reads of the model",
               i,
               value,
               tb_model_counter(
                   i
               )
               ));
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
