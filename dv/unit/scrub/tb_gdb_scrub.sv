// -----------------------------------------------------------------------------
// tb_gdb_scrub.sv : scrubber with the real tables and slot shadow
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_scrub;
  import gdb_pkg::*;

  import "DPI-C" function longint unsigned gdb_ref_secded_encode(input longint unsigned data,
                                                                 input int data_w);

  localparam int unsigned FrameCycles = StepCycles * StepsPerFrame;
  localparam int unsigned WordAddrW = $clog2(NumBeats);
  localparam int unsigned ShadowAddrW = $clog2(NumTraffic);
  localparam int unsigned ReadLag = 2;
  localparam int unsigned NumSec = 6;
  localparam int unsigned NumDed = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic ready = 1'b0;
  gdb_scrub_ctrl_t ctrl = '0;
  gdb_scrub_req_t req;
  gdb_scrub_rsp_t rsp;
  gdb_tbl_wr_t cmd_tbl = '0;
  gdb_tbl_wr_t scrub_tbl, tbl;
  gdb_scrub_evt_t evt;
  gdb_scrub_log_t log;

  logic map_re;
  logic map_bank;
  logic [WordAddrW-1:0] map_addr;
  logic [NumPipes-1:0][MapCodeW-1:0] map_rdata;
  logic [NumPipes-1:0] wgt_re;
  logic wgt_bank;
  logic [WordAddrW-1:0] wgt_addr;
  logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] wgt_rdata;

  logic sh_clear = 1'b0;
  logic [ShadowAddrW-1:0] sh_clear_addr = '0;
  logic cmd_req = 1'b0;
  logic cmd_we = 1'b0;
  logic cmd_bank = 1'b0;
  logic [ShadowAddrW-1:0] cmd_addr = '0;
  logic [ShadowCodeW-1:0] cmd_wdata = '0;
  logic [ShadowCodeW-1:0] cmd_rdata;
  logic scrub_sh_req, scrub_sh_we, scrub_sh_bank;
  logic [ShadowAddrW-1:0] scrub_sh_addr;
  logic [ShadowCodeW-1:0] scrub_sh_wdata, scrub_sh_rdata;
  logic owned;
  logic own_bank = 1'b0;
  logic [BinW-1:0] own_bin = '0;
  logic own_set = 1'b0;
  logic own_clear = 1'b0;
  logic [BinW-1:0] own_upd_bin = '0;

  // Table port of gdb_cmd: write-backs take the cycles no other source uses,
  // and the port is a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tbl <= '0;
    else tbl <= cmd_tbl.valid ? cmd_tbl : scrub_tbl;
  end

  gdb_cmd_scrub u_scrub (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ready_i       (ready),
      .ctrl_i        (ctrl),
      .req_o         (req),
      .rsp_i         (rsp),
      .tbl_i         (cmd_tbl),
      .tbl_o         (scrub_tbl),
      .cmd_req_i     (cmd_req),
      .cmd_we_i      (cmd_we),
      .cmd_bank_i    (cmd_bank),
      .cmd_addr_i    (cmd_addr),
      .shadow_req_o  (scrub_sh_req),
      .shadow_we_o   (scrub_sh_we),
      .shadow_bank_o (scrub_sh_bank),
      .shadow_addr_o (scrub_sh_addr),
      .shadow_wdata_o(scrub_sh_wdata),
      .shadow_rdata_i(scrub_sh_rdata),
      .evt_o         (evt),
      .log_o         (log)
  );

  gdb_bfm_tables u_tables (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tbl_i      (tbl),
      .map_re_i   (map_re),
      .map_bank_i (map_bank),
      .map_addr_i (map_addr),
      .map_rdata_o(map_rdata),
      .wgt_re_i   (wgt_re),
      .wgt_bank_i (wgt_bank),
      .wgt_addr_i (wgt_addr),
      .wgt_rdata_o(wgt_rdata),
      .scrub_req_i(req),
      .scrub_rsp_o(rsp)
  );

  gdb_cmd_shadow u_shadow (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (sh_clear),
      .clear_addr_i (sh_clear_addr),
      .req_i        (cmd_req),
      .we_i         (cmd_we),
      .bank_i       (cmd_bank),
      .addr_i       (cmd_addr),
      .wdata_i      (cmd_wdata),
      .rdata_o      (cmd_rdata),
      .scrub_req_i  (scrub_sh_req),
      .scrub_we_i   (scrub_sh_we),
      .scrub_bank_i (scrub_sh_bank),
      .scrub_addr_i (scrub_sh_addr),
      .scrub_wdata_i(scrub_sh_wdata),
      .scrub_rdata_o(scrub_sh_rdata),
      .own_bank_i   (own_bank),
      .own_bin_i    (own_bin),
      .owned_o      (owned),
      .own_set_i    (own_set),
      .own_clear_i  (own_clear),
      .own_upd_bin_i(own_upd_bin)
  );

  // ---------------------------------------------------------------------------
  // Beamformer read pattern: maps at the beat, weights two cycles later
  // ---------------------------------------------------------------------------
  logic bfm_on = 1'b0;
  logic bfm_bank = 1'b0;
  int unsigned bfm_timer = 0;
  logic bfm_restart = 1'b0;
  logic bfm_restart_bank = 1'b0;
  logic tb_re = 1'b0;
  logic tb_bank = 1'b0;
  logic [WordAddrW-1:0] tb_addr = '0;
  logic [ReadLag-1:0] lag_re = '0;
  logic [ReadLag-1:0] lag_bank;
  logic [ReadLag-1:0][WordAddrW-1:0] lag_addr;

  always @(posedge clk) begin
    if (bfm_restart) begin
      bfm_timer <= 0;
      bfm_bank  <= bfm_restart_bank;
    end else if (bfm_on) begin
      bfm_timer <= (bfm_timer == StepCycles - 1) ? 0 : bfm_timer + 1;
    end
  end

  assign map_re   = (bfm_on && bfm_timer < NumBeats) || tb_re;
  assign map_bank = tb_re ? tb_bank : bfm_bank;
  assign map_addr = tb_re ? tb_addr : WordAddrW'(bfm_timer);

  always @(posedge clk) begin
    lag_re   <= {lag_re[ReadLag-2:0], map_re};
    lag_bank <= {lag_bank[ReadLag-2:0], map_bank};
    lag_addr <= {lag_addr[ReadLag-2:0], map_addr};
  end

  assign wgt_re   = {NumPipes{lag_re[ReadLag-1]}};
  assign wgt_bank = lag_bank[ReadLag-1];
  assign wgt_addr = lag_addr[ReadLag-1];

  // ---------------------------------------------------------------------------
  // Memory contents as written, codes from the C model
  // ---------------------------------------------------------------------------
  logic [WgtCodeW-1:0] wgt_mem[2][NumPipes][NumElem][NumBeats];
  logic [MapCodeW-1:0] map_mem[2][NumPipes][NumBeats];
  logic [ShadowCodeW-1:0] sh_mem[2][NumTraffic];
  int unsigned errors = 0;

  function automatic logic [63:0] encode(input logic [63:0] data, input int unsigned width);
    return gdb_ref_secded_encode(data & ((64'd1 << width) - 1), width);
  endfunction

  function automatic logic [63:0] random_code(input int unsigned width);
    return encode({$urandom, $urandom}, width);
  endfunction

  task automatic fail(input string text);
    $display("FAIL %0d: %s", cycle, text);
    errors++;
  endtask

  task automatic table_write(input gdb_tbl_target_e target, input logic bank,
                             input int unsigned slot, input int unsigned elem,
                             input logic [TblDataW-1:0] data);
    @(negedge clk);
    cmd_tbl        = '0;
    cmd_tbl.valid  = 1'b1;
    cmd_tbl.target = target;
    cmd_tbl.bank   = bank;
    cmd_tbl.addr   = TblAddrW'(slot);
    cmd_tbl.sel    = TblSelW'(elem);
    cmd_tbl.data   = data;
    @(negedge clk);
    cmd_tbl = '0;
  endtask

  task automatic shadow_write(input logic bank, input int unsigned addr,
                              input logic [ShadowCodeW-1:0] code);
    @(negedge clk);
    cmd_req   = 1'b1;
    cmd_we    = 1'b1;
    cmd_bank  = bank;
    cmd_addr  = ShadowAddrW'(addr);
    cmd_wdata = code;
    @(negedge clk);
    cmd_req = 1'b0;
    cmd_we  = 1'b0;
  endtask

  // Every word of both banks, with the sweep writes held off the scrubber
  task automatic fill();
    for (int b = 0; b < 2; b++)
    for (int a = 0; a < NumBeats; a++)
    for (int q = 0; q < NumPipes; q++) begin
      map_mem[b][q][a] = MapCodeW'(random_code(MapDataW));
      table_write(TblMap, 1'(b), 2 * a + q, 0, TblDataW'(map_mem[b][q][a]));
      for (int e = 0; e < NumElem; e++) begin
        wgt_mem[b][q][e][a] = WgtCodeW'(random_code(WgtDataW));
        table_write(TblWgt, 1'(b), 2 * a + q, e, TblDataW'(wgt_mem[b][q][e][a]));
      end
    end
    for (int b = 0; b < 2; b++)
    for (int a = 0; a < NumTraffic; a++) begin
      sh_mem[b][a] = ShadowCodeW'(random_code(ShadowDataW));
      shadow_write(1'(b), a, sh_mem[b][a]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Injected errors
  // ---------------------------------------------------------------------------
  typedef struct {
    gdb_scrub_kind_e kind;
    logic bank;
    int unsigned addr;
    int unsigned pipe;
    int unsigned elem;
  } word_t;

  word_t sec_words[$];
  word_t ded_words[$];
  int unsigned used_rows[logic [12:0]];

  function automatic int unsigned word_width(input gdb_scrub_kind_e kind);
    return (kind == ScrubMap) ? MapCodeW : WgtCodeW;
  endfunction

  // A fresh row (or shadow word) for each error, so each is logged in its own cycle
  function automatic word_t pick_word(input gdb_scrub_kind_e kind, input logic bank);
    word_t w;
    logic [12:0] key;
    do begin
      w.kind = kind;
      w.bank = bank;
      w.addr = (kind == ScrubShadow) ? $urandom_range(NumTraffic - 1, 0) :
                                       $urandom_range(NumBeats - 1, 0);
      w.pipe = $urandom_range(NumPipes - 1, 0);
      w.elem = (kind == ScrubWgt) ? $urandom_range(NumElem - 1, 0) : 0;
      key = {kind == ScrubShadow, bank, 11'(w.addr)};
    end while (used_rows.exists(key));
    used_rows[key] = 1;
    return w;
  endfunction

  function automatic logic [63:0] stored(input word_t w);
    case (w.kind)
      ScrubWgt: return 64'(wgt_mem[w.bank][w.pipe][w.elem][w.addr]);
      ScrubMap: return 64'(map_mem[w.bank][w.pipe][w.addr]);
      default:  return 64'(sh_mem[w.bank][w.addr]);
    endcase
  endfunction

  task automatic write_word(input word_t w, input logic [63:0] code);
    case (w.kind)
      ScrubWgt: table_write(TblWgt, w.bank, 2 * w.addr + w.pipe, w.elem, TblDataW'(code));
      ScrubMap: table_write(TblMap, w.bank, 2 * w.addr + w.pipe, 0, TblDataW'(code));
      default:  shadow_write(w.bank, w.addr, ShadowCodeW'(code));
    endcase
  endtask

  task automatic set_model(input word_t w, input logic [63:0] code);
    case (w.kind)
      ScrubWgt: wgt_mem[w.bank][w.pipe][w.elem][w.addr] = WgtCodeW'(code);
      ScrubMap: map_mem[w.bank][w.pipe][w.addr] = MapCodeW'(code);
      default:  sh_mem[w.bank][w.addr] = ShadowCodeW'(code);
    endcase
  endtask

  // Flip one or two bits; the model keeps the clean code
  task automatic inject(input word_t w, input int unsigned flips);
    logic [63:0] code;
    int unsigned width, a, b;
    width = word_width(w.kind);
    code = stored(w);
    a = $urandom_range(width - 1, 0);
    b = (a + 1 + $urandom_range(width - 2, 0)) % width;
    code[a] = !code[a];
    if (flips == 2) code[b] = !code[b];
    write_word(w, code);
    if (flips == 2) set_model(w, code);
  endtask

  // An uncorrectable shadow word is rebuilt from its slot's map word unless
  // that word is uncorrectable too
  function automatic bit map_uncorrectable(input logic bank, input int unsigned slot);
    foreach (ded_words[i]) begin
      if (ded_words[i].kind == ScrubMap && ded_words[i].bank == bank &&
          2 * ded_words[i].addr + ded_words[i].pipe == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [ShadowCodeW-1:0] rebuilt(input logic bank, input int unsigned slot);
    gdb_map_word_t map;
    gdb_shadow_t shadow;
    map = gdb_map_word_t'(map_mem[bank][slot%2][slot/2][MapDataW-1:0]);
    shadow = '{pad: '0, valid: map.valid, bin: map.bin};
    return ShadowCodeW'(encode(64'(shadow), ShadowDataW));
  endfunction

  // The shadow words that the last pass rebuilt leave the model's error list
  function automatic int unsigned take_rebuilt();
    word_t kept[$];
    int unsigned count;
    count = 0;
    foreach (ded_words[i]) begin
      if (ded_words[i].kind == ScrubShadow &&
          !map_uncorrectable(ded_words[i].bank, ded_words[i].addr)) begin
        sh_mem[ded_words[i].bank][ded_words[i].addr] =
            rebuilt(ded_words[i].bank, ded_words[i].addr);
        count++;
      end else begin
        kept.push_back(ded_words[i]);
      end
    end
    ded_words = kept;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Events, the log and the sweep position
  // ---------------------------------------------------------------------------
  // Rows hold at most one injected double error, so a cycle reports at most one
  // table word, and a second count in that cycle is a shadow word
  typedef struct {
    longint unsigned cycle;
    int unsigned tables;
    int unsigned shadow;
    gdb_scrub_log_t entry;
  } ded_event_t;

  int unsigned sec_total = 0;
  int unsigned ded_total = 0;
  ded_event_t ded_events[$];
  longint unsigned row_end = 0;
  longint unsigned word_end = 0;
  longint unsigned row_end_first = 0;
  longint unsigned word_end_first = 0;
  int unsigned row_visits = 0;
  int unsigned word_visits = 0;
  int unsigned drops_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      sec_total <= sec_total + evt.sec;
      ded_total <= ded_total + evt.ded;
      if (evt.ded != 0) begin
        ded_event_t event_now;
        event_now.cycle = cycle;
        event_now.entry = log;
        event_now.tables = (log.valid && log.kind != ScrubShadow) ? 1 : 0;
        event_now.shadow = evt.ded - event_now.tables;
        ded_events.push_back(event_now);
        if (!log.valid) fail("uncorrectable word counted without a log entry");
        if (event_now.shadow > 1) fail("more than one shadow word in a cycle");
      end
      if (log.valid && evt.ded == 0) fail("log entry without a count");
      if (rsp.wb_dropped) drops_seen <= drops_seen + 1;
      if (u_scrub.row_valid_q) begin
        row_visits <= row_visits + 1;
        if (u_scrub.row_bank_q && u_scrub.row_addr_q == BeatW'(NumBeats - 1)) begin
          row_end <= cycle;
          if (row_end_first == 0) row_end_first <= cycle;
        end
      end
      if (u_scrub.sh_take) begin
        word_visits <= word_visits + 1;
        if (u_scrub.sh_rbank_q && u_scrub.sh_raddr_q == ShadowAddrW'(NumTraffic - 1)) begin
          word_end <= cycle;
          if (word_end_first == 0) word_end_first <= cycle;
        end
      end
    end
  end

  // Uncorrectable words found in a window, by kind
  function automatic int unsigned ded_found(input logic shadow, input longint unsigned from,
                                            input longint unsigned to);
    int unsigned found;
    found = 0;
    foreach (ded_events[i]) begin
      if (ded_events[i].cycle > from && ded_events[i].cycle <= to) begin
        found += shadow ? ded_events[i].shadow : ded_events[i].tables;
      end
    end
    return found;
  endfunction

  function automatic int unsigned times_logged(input word_t w, input longint unsigned from,
                                               input longint unsigned to);
    int unsigned found;
    gdb_scrub_log_t entry;
    found = 0;
    foreach (ded_events[i]) begin
      entry = ded_events[i].entry;
      if (ded_events[i].cycle > from && ded_events[i].cycle <= to && entry.valid &&
          entry.kind == w.kind && entry.bank == w.bank && entry.elem == 4'(w.elem) &&
          entry.slot == SlotW'((w.kind == ScrubShadow) ? w.addr : 2 * w.addr + w.pipe)) begin
        found++;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Read-back through the beamformer and command ports
  // ---------------------------------------------------------------------------
  task automatic check_contents(input string phase);
    int unsigned bad;
    bad = 0;
    for (int b = 0; b < 2; b++)
    for (int a = 0; a < NumBeats; a++) begin
      @(negedge clk);
      tb_re   = 1'b1;
      tb_bank = 1'(b);
      tb_addr = WordAddrW'(a);
      @(negedge clk);
      tb_re = 1'b0;
      for (int q = 0; q < NumPipes; q++) begin
        if (map_rdata[q] !== map_mem[b][q][a]) begin
          if (bad < 10) fail($sformatf("%s: map bank %0d slot %0d", phase, b, 2 * a + q));
          bad++;
        end
      end
      @(negedge clk);
      @(negedge clk);
      for (int q = 0; q < NumPipes; q++)
      for (int e = 0; e < NumElem; e++) begin
        if (wgt_rdata[q][e] !== wgt_mem[b][q][e][a]) begin
          if (bad < 10) begin
            fail($sformatf("%s: weight bank %0d slot %0d element %0d", phase, b, 2 * a + q, e));
          end
          bad++;
        end
      end
    end
    for (int b = 0; b < 2; b++)
    for (int a = 0; a < NumTraffic; a++) begin
      @(negedge clk);
      cmd_req  = 1'b1;
      cmd_we   = 1'b0;
      cmd_bank = 1'(b);
      cmd_addr = ShadowAddrW'(a);
      @(negedge clk);
      cmd_req = 1'b0;
      if (cmd_rdata !== sh_mem[b][a]) begin
        if (bad < 10) fail($sformatf("%s: shadow bank %0d word %0d", phase, b, a));
        bad++;
      end
    end
    $display("%s: %0d words differ from the written codes", phase, bad);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  // Wait for the next pass end of both walks; the windows run from the pass
  // ends before the call to the first ones after it
  longint unsigned row_from, word_from, row_to, word_to;

  task automatic next_pass(input longint unsigned started);
    row_from = (row_end == 0) ? started : row_end;
    word_from = (word_end == 0) ? started : word_end;
    row_end_first = 0;
    word_end_first = 0;
    while (row_end_first == 0 || word_end_first == 0) begin
      @(posedge clk);
      if (cycle - started > 4 * FrameCycles) begin
        fail("sweep did not finish");
        break;
      end
    end
    row_to  = row_end_first;
    word_to = word_end_first;
  endtask

  // Uncorrectable words of one pass: each found and logged once
  task automatic check_pass(input string phase);
    int unsigned tables, shadow, want_tables, want_shadow;
    want_tables = 0;
    want_shadow = 0;
    foreach (ded_words[i]) begin
      if (ded_words[i].kind == ScrubShadow) want_shadow++;
      else want_tables++;
    end
    tables = ded_found(1'b0, row_from, row_to);
    shadow = ded_found(1'b1, word_from, word_to);
    $display("%s: %0d uncorrectable table words (%0d injected), %0d shadow words (%0d)", phase,
             tables, want_tables, shadow, want_shadow);
    if (tables != want_tables || shadow != want_shadow) fail($sformatf("%s: counts", phase));
    foreach (ded_words[i]) begin
      int unsigned logged;
      if (ded_words[i].kind == ScrubShadow) logged = times_logged(ded_words[i], word_from, word_to);
      else logged = times_logged(ded_words[i], row_from, row_to);
      // A shadow word can share its cycle with a table word, which takes the log
      if (logged > 1 || (logged == 0 && ded_words[i].kind != ScrubShadow)) begin
        fail($sformatf("%s: word %0d logged %0d times", phase, i, logged));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case 1: every kind, both banks, under the beamformer read pattern
  // ---------------------------------------------------------------------------
  task automatic case_sweep();
    longint unsigned started, sweep_cycles;
    int unsigned sec_after, rebuilds;
    $display("case: single and double errors in every table kind, GAP 0, reads 1,152 in 1,280");
    for (int k = 0; k < 3; k++)
    for (int b = 0; b < 2; b++) begin
      for (int n = 0; n < NumSec; n++) begin
        word_t w;
        w = pick_word(gdb_scrub_kind_e'(k), 1'(b));
        sec_words.push_back(w);
        inject(w, 1);
      end
      for (int n = 0; n < NumDed; n++) begin
        word_t w;
        w = pick_word(gdb_scrub_kind_e'(k), 1'(b));
        ded_words.push_back(w);
        inject(w, 2);
      end
    end

    @(negedge clk);
    bfm_on = 1'b1;
    wait_cycles(300);
    @(negedge clk);
    ctrl  = '{enable: 1'b1, gap: '0};
    ready = 1'b1;
    started = cycle;
    next_pass(started);
    sweep_cycles = ((row_to > word_to) ? row_to : word_to) - started;
    wait_cycles(100);
    $display("first pass, the shadow walk waiting at each uncorrectable word: %0d cycles",
             sweep_cycles);
    if (sweep_cycles > FrameCycles) fail("first pass longer than one frame");
    check_pass("first pass");
    rebuilds = take_rebuilt();
    $display("first pass: %0d shadow words rebuilt from their map words", rebuilds);
    if (sec_total != sec_words.size() + rebuilds) begin
      fail($sformatf("rewrote %0d words, injected %0d single errors and %0d rebuilds", sec_total,
                     sec_words.size(), rebuilds));
    end

    // A second pass finds the double errors left again and nothing to correct
    sec_after = sec_total;
    next_pass(cycle);
    sweep_cycles = row_to - row_from;
    if (word_to - word_from > sweep_cycles) sweep_cycles = word_to - word_from;
    wait_cycles(100);
    $display("sweep of both banks at GAP 0 under the read pattern: %0d cycles (target %0d)",
             sweep_cycles, FrameCycles);
    if (sweep_cycles > FrameCycles) fail("sweep longer than one frame");
    check_pass("second pass");
    $display("second pass: %0d corrected", sec_total - sec_after);
    if (sec_total != sec_after) fail("a corrected word was counted again");

    @(negedge clk);
    ctrl.enable = 1'b0;
    bfm_on = 1'b0;
    wait_cycles(50);
    check_contents("after the sweeps");
  endtask

  // ---------------------------------------------------------------------------
  // Case 2: a table or command write to the word after the scrubber read it
  // ---------------------------------------------------------------------------
  word_t race_word;
  logic race_armed = 1'b0;
  logic race_written = 1'b0;
  logic race_on_port = 1'b0;
  int unsigned race_before = 0;
  int unsigned race_after = 0;

  // Write-backs of the race word ahead of the command write, and after it. A
  // table write is compared on the port register, a cycle after the command.
  always @(posedge clk) begin
    logic hit, after;
    hit   = 1'b0;
    after = race_on_port;
    if (race_armed) begin
      if (race_word.kind == ScrubShadow) begin
        hit = scrub_sh_req && scrub_sh_we && scrub_sh_bank == race_word.bank &&
              scrub_sh_addr == ShadowAddrW'(race_word.addr);
        after = race_written;
      end else begin
        hit = req.wb && tbl.bank == race_word.bank &&
              tbl.addr == TblAddrW'(2 * race_word.addr + race_word.pipe) &&
              (race_word.kind == ScrubMap ? tbl.target == TblMap :
               tbl.target == TblWgt && tbl.sel == TblSelW'(race_word.elem));
      end
    end
    if (hit && !after) race_before <= race_before + 1;
    if (hit && after) race_after <= race_after + 1;
    race_on_port <= race_written;
  end

  task automatic case_race();
    logic [63:0] fresh;
    int unsigned base;
    $display("case: write-back against a table or shadow write to the same word");
    base = sec_total;
    @(negedge clk);
    bfm_on = 1'b1;
    ctrl   = '{enable: 1'b1, gap: '0};
    for (int k = 0; k < 3; k++) begin
      // Delay -1 writes in the cycle the read data returns, the others count
      // from the cycle after it
      for (int delay = -1; delay < 4; delay++) begin
        race_word = pick_word(gdb_scrub_kind_e'(k), 1'b1);
        inject(race_word, 1);
        fresh = random_code((race_word.kind == ScrubMap) ? MapDataW : WgtDataW);
        @(negedge clk);
        race_written = 1'b0;
        race_armed   = 1'b1;

        // The cycle the scrubber reads, or takes, the row or word
        forever begin
          @(posedge clk);
          if (delay < 0) begin
            if (race_word.kind == ScrubShadow) begin
              if (scrub_sh_req && !scrub_sh_we && scrub_sh_bank == race_word.bank &&
                  scrub_sh_addr == ShadowAddrW'(race_word.addr)) begin
                break;
              end
            end else if (u_tables.scrub_read && u_tables.scrub_head.bank == race_word.bank &&
                         u_tables.scrub_head.addr == BeatW'(race_word.addr) &&
                         u_tables.scrub_head.epoch == u_scrub.epoch_q) begin
              break;
            end
          end else if (race_word.kind == ScrubShadow) begin
            if (u_scrub.sh_take && u_scrub.sh_rbank_q == race_word.bank &&
                u_scrub.sh_raddr_q == ShadowAddrW'(race_word.addr)) begin
              break;
            end
          end else if (u_scrub.take && rsp.bank == race_word.bank &&
                       rsp.addr == BeatW'(race_word.addr)) begin
            break;
          end
        end
        if (delay > 0) repeat (delay) @(posedge clk);
        @(negedge clk);
        race_written = 1'b1;
        if (race_word.kind == ScrubShadow) begin
          cmd_req   = 1'b1;
          cmd_we    = 1'b1;
          cmd_bank  = race_word.bank;
          cmd_addr  = ShadowAddrW'(race_word.addr);
          cmd_wdata = ShadowCodeW'(fresh);
        end else begin
          cmd_tbl        = '0;
          cmd_tbl.valid  = 1'b1;
          cmd_tbl.target = (race_word.kind == ScrubMap) ? TblMap : TblWgt;
          cmd_tbl.bank   = race_word.bank;
          cmd_tbl.addr   = TblAddrW'(2 * race_word.addr + race_word.pipe);
          cmd_tbl.sel    = TblSelW'(race_word.elem);
          cmd_tbl.data   = TblDataW'(fresh);
        end
        @(negedge clk);
        cmd_req = 1'b0;
        cmd_we  = 1'b0;
        cmd_tbl = '0;
        set_model(race_word, fresh);
        wait_cycles(2 * StepCycles);
        @(negedge clk);
        race_armed = 1'b0;
      end
    end
    wait_cycles(100);
    $display("race: %0d corrected, %0d write-backs ahead of the command write, %0d after it",
             sec_total - base, race_before, race_after);
    if (race_after != 0) fail("a write-back landed after a write to its word");
    if (sec_total - base != race_before) fail("a dropped write-back was counted");
    @(negedge clk);
    ctrl.enable = 1'b0;
    bfm_on = 1'b0;
    wait_cycles(50);
    check_contents("after the races");
  endtask

  // ---------------------------------------------------------------------------
  // Case 3: the bank of a write-back becomes active before it lands
  // ---------------------------------------------------------------------------
  task automatic case_swap();
    word_t w, neighbour;
    int unsigned base, drops, logged;
    longint unsigned started;
    $display("case: write-back across a swap at the frame boundary");
    base  = sec_total;
    drops = drops_seen;
    w = pick_word(ScrubWgt, 1'b1);
    inject(w, 1);

    // A double error in the same row is reported at the first visit only
    neighbour = w;
    neighbour.kind = ScrubMap;
    neighbour.elem = 0;
    inject(neighbour, 2);
    started = cycle;
    @(negedge clk);
    bfm_on = 1'b1;
    ctrl = '{enable: 1'b1, gap: '0};
    forever begin
      @(posedge clk);
      if (u_scrub.hold_start && u_scrub.row_bank_q == w.bank &&
          u_scrub.row_addr_q == BeatW'(w.addr)) begin
        break;
      end
    end
    // The next step reads the new bank from the cycle the write-back reaches the RAMs
    @(negedge clk);
    bfm_restart = 1'b1;
    bfm_restart_bank = 1'b1;
    @(negedge clk);
    bfm_restart = 1'b0;
    wait_cycles(3 * StepCycles);
    $display("swap: %0d write-backs dropped, %0d corrected", drops_seen - drops,
             sec_total - base);
    if (drops_seen - drops == 0) fail("write-back across the swap was not dropped");
    if (sec_total - base != 1) fail("word not corrected exactly once after the swap");
    logged = times_logged(neighbour, started, cycle);
    $display("swap: double error in the same row logged %0d times", logged);
    if (logged != 1) fail("double error of a row visited again reported twice");
    @(negedge clk);
    ctrl.enable = 1'b0;
    bfm_on = 1'b0;
    wait_cycles(50);
    check_contents("after the swap");
  endtask

  // ---------------------------------------------------------------------------
  // Case 4: GAP and enable
  // ---------------------------------------------------------------------------
  int unsigned gaps[3] = '{0, 3, 17};

  task automatic case_rate();
    longint unsigned last_row, last_word;
    int unsigned rows, words, bad_row, bad_word;
    $display("case: GAP and enable, no beamformer reads");
    foreach (gaps[g]) begin
      @(negedge clk);
      ctrl = '{enable: 1'b1, gap: ScrubGapW'(gaps[g])};
      wait_cycles(4 * (gaps[g] + 1) + 20);
      rows = 0;
      words = 0;
      bad_row = 0;
      bad_word = 0;
      last_row = 0;
      last_word = 0;
      repeat (200 * (gaps[g] + 1)) begin
        @(posedge clk);
        if (rsp.valid) begin
          if (last_row != 0 && cycle - last_row != longint'(gaps[g] + 1)) bad_row++;
          last_row = cycle;
          rows++;
        end
        if (scrub_sh_req && !scrub_sh_we) begin
          if (last_word != 0 && cycle - last_word != longint'(gaps[g] + 1)) bad_word++;
          last_word = cycle;
          words++;
        end
      end
      $display("GAP %0d: %0d row reads, %0d shadow reads, %0d and %0d off the spacing", gaps[g],
               rows, words, bad_row, bad_word);
      if (bad_row != 0 || bad_word != 0 || rows < 199 || words < 199) begin
        fail($sformatf("visits not spaced by GAP + 1 at GAP %0d", gaps[g]));
      end
    end

    // Row reads already queued in the tables still run at the GAP spacing
    @(negedge clk);
    ctrl.enable = 1'b0;
    last_row = cycle;
    rows  = 0;
    words = 0;
    bad_row = 0;
    repeat (5000) begin
      @(posedge clk);
      if (rsp.valid) begin
        rows++;
        if (cycle - last_row > longint'(ScrubQueueDepth * (gaps[2] + 1) + 4)) bad_row++;
      end
      if (scrub_sh_req) words++;
    end
    $display("off: %0d queued row reads, %0d shadow reads in 5,000 cycles", rows, words);
    if (rows > ScrubQueueDepth || bad_row != 0 || words > 1) fail("scrubber ran while off");
    rows  = row_visits;
    words = word_visits;
    @(negedge clk);
    ctrl.enable = 1'b1;
    wait_cycles(100);
    if (row_visits == rows || word_visits == words) fail("scrubber did not resume");
  endtask

  // ---------------------------------------------------------------------------
  // Bin ownership
  // ---------------------------------------------------------------------------
  // Only a map claims or releases a bin (datasheet, section 5.2), so the
  // scrubber's shadow corrections must leave every owned flag as set here.
  // The command bank follows the ownership bank, as in gdb_cmd.
  bit owner_model[2][FeedK];

  task automatic own_update(input logic bank, input int unsigned bin, input bit claim);
    @(negedge clk);
    cmd_bank    = bank;
    own_bank    = bank;
    own_upd_bin = BinW'(bin);
    own_set     = claim;
    own_clear   = !claim;
    @(negedge clk);
    own_set   = 1'b0;
    own_clear = 1'b0;
    owner_model[bank][bin] = claim;
  endtask

  // Every bin clear, then a random set claimed and part of it released
  task automatic own_setup();
    for (int b = 0; b < 2; b++)
    for (int bin = 0; bin < FeedK; bin++) own_update(1'(b), bin, 1'b0);
    for (int b = 0; b < 2; b++) begin
      repeat (300) own_update(1'(b), $urandom_range(FeedK - 1, 0), 1'b1);
      repeat (60) own_update(1'(b), $urandom_range(FeedK - 1, 0), 1'b0);
    end
  endtask

  // The flag of each bin of both banks, read with its address held two cycles
  task automatic own_check(input string label);
    int unsigned ones, wrong;
    ones  = 0;
    wrong = 0;
    for (int b = 0; b < 2; b++)
    for (int bin = 0; bin < FeedK; bin++) begin
      @(negedge clk);
      cmd_bank = 1'(b);
      own_bank = 1'(b);
      own_bin  = BinW'(bin);
      repeat (2) @(negedge clk);
      if (owned !== owner_model[b][bin]) begin
        if (wrong < 5) begin
          $display("owned flag of bank %0d bin %0d reads %b, expected %b", b, bin, owned,
                   owner_model[b][bin]);
        end
        wrong++;
      end
      if (owner_model[b][bin]) ones++;
    end
    $display("ownership %s: %0d of %0d bins owned, %0d flags wrong", label, ones, 2 * FeedK,
             wrong);
    if (wrong != 0) fail($sformatf("owned flags %s", label));
    if (ones == 0 || ones == 2 * FeedK) fail("ownership check saw a single value");
  endtask

  // Cycle watchdog, about fifteen times the length of a passing run
  localparam int unsigned WatchdogCycles = 6_400_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d cycles", WatchdogCycles);
  end

  initial begin
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fill();
    own_setup();
    own_check("before the scrubber");
    case_sweep();
    case_race();
    case_swap();
    case_rate();
    @(negedge clk);
    ctrl.enable = 1'b0;
    wait_cycles(50);
    own_check("after the sweeps");
    if (errors == 0) $display("PASS tb_gdb_scrub");
    else $display("FAIL tb_gdb_scrub: %0d errors", errors);
    $finish;
  end

endmodule
