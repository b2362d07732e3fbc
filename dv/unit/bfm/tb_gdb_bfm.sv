// -----------------------------------------------------------------------------
// tb_gdb_bfm.sv : beamformer smoke test
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_bfm;
  import gdb_pkg::*;

  localparam int unsigned Bins = 1 << SubW;
  localparam int unsigned Loaded = 96;
  localparam longint MaxMag = (longint'(1) << (CascW - 1)) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  gdb_cfg_t cfg;
  logic rdy_valid;
  gdb_ctrn_rdy_t rdy;
  logic rd_valid;
  gdb_ctrn_rd_t rd;
  gdb_ctrn_data_t rd_data;
  gdb_tbl_wr_t tbl;
  logic beat_valid;
  gdb_beat_t beat;
  gdb_bfm_evt_t evt;
  gdb_ded_log_t ded_log;

  always #1.5625 clk = !clk;

  gdb_bfm u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .rdy_valid_i (rdy_valid),
      .rdy_i       (rdy),
      .rd_valid_o  (rd_valid),
      .rd_o        (rd),
      .rd_data_i   (rd_data),
      .tbl_i       (tbl),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .evt_o       (evt),
      .ded_log_o   (ded_log)
  );

  // ---------------------------------------------------------------------------
  // Hsiao code written from the arithmetic specification
  // ---------------------------------------------------------------------------
  int unsigned columns[56];

  function automatic void make_columns();
    int unsigned n;
    n = 0;
    for (int weight = 3; weight <= 5; weight += 2)
    for (int value = 0; value < 128; value++)
    if ($countones(value) == weight && n < 56) begin
      columns[n] = value;
      n++;
    end
  endfunction

  function automatic logic [63:0] encode(input logic [63:0] data, input int unsigned width);
    logic [6:0] check;
    check = '0;
    for (int d = 0; d < width; d++) if (data[d]) check ^= 7'(columns[d]);
    return data | (64'(check) << width);
  endfunction

  // ---------------------------------------------------------------------------
  // Corner-turn model: X[half][element][sub-channel]
  // ---------------------------------------------------------------------------
  cplx18_t xmem[2][NumElem][Bins];
  gdb_ctrn_rd_t rd_pipe[CtrnRdLat];
  logic rd_valid_pipe[CtrnRdLat];

  always @(posedge clk) begin
    rd_pipe[0] <= rd;
    rd_valid_pipe[0] <= rd_valid;
    for (int d = 1; d < CtrnRdLat; d++) begin
      rd_pipe[d] <= rd_pipe[d-1];
      rd_valid_pipe[d] <= rd_valid_pipe[d-1];
    end
  end

  always_comb begin
    for (int q = 0; q < NumPipes; q++)
    for (int e = 0; e < NumElem; e++)
    rd_data[q][e] = rd_valid_pipe[CtrnRdLat-1] ?
            xmem[rd_pipe[CtrnRdLat-1].half][e][rd_pipe[CtrnRdLat-1].sub[q]] : 'x;
  end

  // ---------------------------------------------------------------------------
  // Tables as written, and the injected faults
  // ---------------------------------------------------------------------------
  gdb_map_t map_ref[2][NumSlots];
  int unsigned map_fault[2][NumSlots];
  cplx16_t wgt_ref[2][NumSlots][NumElem];
  int unsigned wgt_fault[2][NumSlots][NumElem];
  int unsigned errors = 0;
  int unsigned exp_wgt_sec, exp_wgt_ded, exp_map_sec, exp_map_ded, exp_sat;
  int unsigned got_wgt_sec, got_wgt_ded, got_map_sec, got_map_ded, got_sat, got_logs;

  function automatic logic [63:0] corrupt(input logic [63:0] code, input int unsigned faults,
                                          input int unsigned width);
    int unsigned a, b;
    a = $urandom_range(width - 1, 0);
    b = (a + 1 + $urandom_range(width - 2, 0)) % width;
    if (faults >= 1) code[a] = !code[a];
    if (faults >= 2) code[b] = !code[b];
    return code;
  endfunction

  task automatic write_table(input gdb_tbl_target_e target, input logic bank,
                             input int unsigned slot, input int unsigned sel,
                             input logic [TblDataW-1:0] data);
    @(negedge clk);
    tbl        = '0;
    tbl.valid  = 1'b1;
    tbl.target = target;
    tbl.bank   = bank;
    tbl.addr   = TblAddrW'(slot);
    tbl.sel    = TblSelW'(sel);
    tbl.data   = data;
    @(negedge clk);
    tbl = '0;
  endtask

  task automatic load_bank(input logic bank);
    for (int slot = 0; slot < NumSlots; slot++) begin
      map_ref[bank][slot]   = '0;
      map_fault[bank][slot] = 0;
      for (int e = 0; e < NumElem; e++) begin
        wgt_ref[bank][slot][e]   = '0;
        wgt_fault[bank][slot][e] = 0;
      end
    end
    for (int n = 0; n < Loaded; n++) begin
      int unsigned slot;
      gdb_map_t m;
      slot = (n < Loaded / 2) ? n : NumSlots - Loaded + n;
      m = gdb_map_t'($urandom);
      m.valid = (n % 9 != 4);
      m.user_sub = (n % 5 == 0) ? SubW'(Bins - 1) : SubW'($urandom);
      m.bin = BinW'($urandom);
      map_ref[bank][slot] = m;
      map_fault[bank][slot] = (n % 17 == 5) ? 1 : (n % 23 == 7) ? 2 : 0;
      write_table(TblMap, bank, slot, 0, TblDataW'(corrupt(
                  encode(64'(m), MapDataW), map_fault[bank][slot], MapCodeW)));
      for (int e = 0; e < NumElem; e++) begin
        cplx16_t w;
        w.i = WgtW'($urandom);
        w.q = WgtW'($urandom);
        if (n % 11 == 3) begin
          w.i = 16'sh7fff;
          w.q = 16'sh7fff;
        end
        wgt_ref[bank][slot][e] = w;
        wgt_fault[bank][slot][e] = ($urandom_range(40, 0) == 0) ?
            1 : ($urandom_range(40, 0) == 0) ? 2 : 0;
        write_table(TblWgt, bank, slot, e, TblDataW'(corrupt(
                    encode(64'(w), WgtDataW), wgt_fault[bank][slot][e], WgtCodeW)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected beat, arithmetic section 5
  // ---------------------------------------------------------------------------
  function automatic longint rnd(input longint a, input int s);
    longint q, r;
    q = a >>> s;
    r = a - (q <<< s);
    if (r > (longint'(1) << (s - 1))) return q + 1;
    if (r < (longint'(1) << (s - 1))) return q;
    return q + (q & 1);
  endfunction

  function automatic longint sat(input longint a, inout int unsigned count);
    if (a > MaxMag) begin
      count++;
      return MaxMag;
    end
    if (a < -MaxMag) begin
      count++;
      return -MaxMag;
    end
    return a;
  endfunction

  int unsigned beats_seen = 0;
  int unsigned first_beat_cycles[2];
  int unsigned rdy_cycles[2];
  int unsigned cycle = 0;
  logic step_half;
  logic step_bank;
  int unsigned step_index = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      got_wgt_sec += evt.wgt_sec;
      got_wgt_ded += evt.wgt_ded;
      got_map_sec += evt.map_sec;
      got_map_ded += evt.map_ded;
      got_sat += evt.sat;
      got_logs += ded_log.valid;
    end
    if (beat_valid) begin
      check_beat();
    end
  end

  task automatic check_beat();
    int unsigned b;
    b = beat.tag.beat;
    if (b == 0) first_beat_cycles[step_index] = cycle;
    beats_seen++;
    if (beat.tag.bank !== step_bank || beat.tag.swap !== 1'b0 || beat.tag.degraded !== 1'b0 ||
        beat.tag.frame !== 16'h1234 || beat.tag.step !== StepW'(7 + step_index)) begin
      errors++;
      $display("TAG beat %0d: %p", b, beat.tag);
    end
    for (int q = 0; q < NumPipes; q++) begin
      int unsigned slot;
      gdb_map_t m;
      bit active;
      longint acc_i, acc_q;
      longint exp_i, exp_q;
      slot = 2 * b + q;
      m = map_ref[step_bank][slot];
      active = m.valid && map_fault[step_bank][slot] < 2;
      acc_i = 0;
      acc_q = 0;
      if (map_fault[step_bank][slot] == 1) exp_map_sec++;
      if (map_fault[step_bank][slot] == 2) exp_map_ded++;
      if (active) begin
        for (int e = 0; e < NumElem; e++) begin
          cplx18_t x;
          cplx16_t w;
          x = xmem[step_half][e][m.user_sub];
          w = wgt_ref[step_bank][slot][e];
          if (wgt_fault[step_bank][slot][e] == 1) exp_wgt_sec++;
          if (wgt_fault[step_bank][slot][e] == 2) begin
            exp_wgt_ded++;
            continue;
          end
          acc_i += longint'(x.i) * longint'(w.i) - longint'(x.q) * longint'(w.q);
          acc_q += longint'(x.i) * longint'(w.q) + longint'(x.q) * longint'(w.i);
        end
      end
      exp_i = sat(rnd(acc_i, BfmShift), exp_sat);
      exp_q = sat(rnd(acc_q, BfmShift), exp_sat);
      if (beat.data[q].i !== CascW'(exp_i) || beat.data[q].q !== CascW'(exp_q)) begin
        errors++;
        if (errors < 10)
          $display(
              "DATA slot %0d: got %0d,%0d exp %0d,%0d",
              slot,
              $signed(
                  beat.data[q].i
              ),
              $signed(
                  beat.data[q].q
              ),
              exp_i,
              exp_q
          );
      end
      if (beat.map[q].valid !== active || (active && (beat.map[q].user_sub !== m.user_sub ||
          beat.map[q].bin !== m.bin || beat.map[q].gain !== m.gain))) begin
        errors++;
        if (errors < 10) $display("MAP slot %0d", slot);
      end
    end
    if (b == NumBeats - 1) step_index++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    make_columns();
    cfg       = '0;
    rdy_valid = 1'b0;
    rdy       = '0;
    tbl       = '0;
    for (int h = 0; h < 2; h++)
    for (int e = 0; e < NumElem; e++)
    for (int k = 0; k < Bins; k++) begin
      xmem[h][e][k].i = AnaW'($urandom);
      xmem[h][e][k].q = AnaW'($urandom);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Sweep both banks, then load bank 1
    for (int a = 0; a < NumBeats; a++) begin
      @(negedge clk);
      tbl       = '0;
      tbl.valid = 1'b1;
      tbl.sweep = 1'b1;
      tbl.addr  = TblAddrW'(a);
    end
    @(negedge clk);
    tbl = '0;
    load_bank(1'b1);

    // Two steps on bank 1 from halves 0 and 1, offset 0
    cfg.enable      = 1'b1;
    cfg.offset      = '0;
    cfg.active_bank = 1'b1;
    step_bank       = 1'b1;
    for (int s = 0; s < 2; s++) begin
      repeat (20) @(negedge clk);
      if (s == 1) cfg.offset = OffsetW'(MaxOffset);
      step_half     = 1'(s);
      rdy_valid     = 1'b1;
      rdy.half      = 1'(s);
      rdy.tag.start = 1'b0;
      rdy.tag.frame = 32'h0005_1234;
      rdy.tag.step  = StepW'(7 + s);
      rdy_cycles[s] = cycle;
      @(negedge clk);
      rdy_valid = 1'b0;
      // Standby bank writes while the step reads bank 1
      if (s == 1) begin
        for (int n = 0; n < 200; n++) begin
          write_table(TblWgt, 1'b0, $urandom_range(NumSlots - 1, 0), $urandom_range(NumElem - 1, 0),
                      TblDataW'($urandom));
        end
        for (int n = 0; n < 100; n++) begin
          write_table(TblMap, 1'b0, $urandom_range(NumSlots - 1, 0), 0, TblDataW'($urandom));
        end
        repeat (StepCycles - 21 - 600) @(negedge clk);
      end else begin
        repeat (StepCycles - 21) @(negedge clk);
      end
    end
    repeat (MaxOffset) @(negedge clk);
    repeat (50) @(negedge clk);

    if (beats_seen != 2 * NumBeats) begin
      errors++;
      $display("BEATS %0d", beats_seen);
    end
    if (got_wgt_sec != exp_wgt_sec || got_wgt_ded != exp_wgt_ded || got_map_sec != exp_map_sec ||
        got_map_ded != exp_map_ded || got_sat != exp_sat || got_logs == 0) begin
      errors++;
      $display("COUNTS wsec %0d/%0d wded %0d/%0d msec %0d/%0d mded %0d/%0d sat %0d/%0d logs %0d",
               got_wgt_sec, exp_wgt_sec, got_wgt_ded, exp_wgt_ded, got_map_sec, exp_map_sec,
               got_map_ded, exp_map_ded, got_sat, exp_sat, got_logs);
    end
    if (first_beat_cycles[1] - rdy_cycles[1] != first_beat_cycles[0] - rdy_cycles[0] + MaxOffset)
    begin
      errors++;
      $display("OFFSET: first beat %0d cycles after the pulse",
               first_beat_cycles[1] - rdy_cycles[1]);
    end
    $display("bfm: first beat %0d cycles after the ready pulse (offset 0)",
             first_beat_cycles[0] - rdy_cycles[0]);
    $display("bfm: %0d beats, wsec %0d wded %0d msec %0d mded %0d sat %0d, %0d errors", beats_seen,
             got_wgt_sec, got_wgt_ded, got_map_sec, got_map_ded, got_sat, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
