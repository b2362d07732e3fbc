// -----------------------------------------------------------------------------
// gdb_cmd_scrub.sv : SECDED scrubber of the tables and slot shadow
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_scrub
  import gdb_pkg::*;
#(
    localparam int unsigned ShadowAddrW = $clog2(NumTraffic)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            ready_i,
    input gdb_scrub_ctrl_t ctrl_i,

    // Table rows in gdb_bfm
    output gdb_scrub_req_t req_o,
    input  gdb_scrub_rsp_t rsp_i,

    // Table port: the write of the other sources, and the write-back
    input  gdb_tbl_wr_t tbl_i,
    output gdb_tbl_wr_t tbl_o,

    // Slot shadow: the command's access, and the scrubber's own
    input  logic                   cmd_req_i,
    input  logic                   cmd_we_i,
    input  logic                   cmd_bank_i,
    input  logic [ShadowAddrW-1:0] cmd_addr_i,
    output logic                   shadow_req_o,
    output logic                   shadow_we_o,
    output logic                   shadow_bank_o,
    output logic [ShadowAddrW-1:0] shadow_addr_o,
    output logic [ShadowCodeW-1:0] shadow_wdata_o,
    input  logic [ShadowCodeW-1:0] shadow_rdata_i,

    output gdb_scrub_evt_t evt_o,
    output gdb_scrub_log_t log_o
);

  localparam int unsigned ElemIndexW = $clog2(NumElem);
  localparam int unsigned NumWords = NumPipes + NumPipes * NumElem;
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned CreditW = $clog2(ScrubQueueDepth + 1);

  // Row words: the map words of both pipes, then the weights of pipe 0 and 1
  function automatic logic word_is_map(input logic [WordW-1:0] word);
    return word < WordW'(NumPipes);
  endfunction

  function automatic logic word_pipe(input logic [WordW-1:0] word);
    logic [ElemIndexW:0] index;
    index = (ElemIndexW + 1)'(word - WordW'(NumPipes));
    return word_is_map(word) ? word[0] : index[ElemIndexW];
  endfunction

  function automatic logic [ElemIndexW-1:0] word_elem(input logic [WordW-1:0] word);
    logic [ElemIndexW-1:0] index;
    index = ElemIndexW'(word - WordW'(NumPipes));
    return word_is_map(word) ? '0 : index;
  endfunction

  // Words of a row that a table write reaches, the data is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NumWords-1:0] row_hits(input gdb_tbl_wr_t write, input logic bank,
                                                   input logic [BeatW-1:0] addr);
    row_hits = '0;
    if (write.valid && write.sweep) begin
      if (write.addr[BeatW-1:0] == addr) row_hits = '1;
    end else if (write.valid && write.bank == bank && write.addr[SlotW-1:1] == addr) begin
      if (write.target == TblMap) begin
        row_hits[WordW'(write.addr[0])] = 1'b1;
      end else if (write.target == TblWgt && write.sel < TblSelW'(NumElem)) begin
        row_hits[WordW'(NumPipes)+WordW'({write.addr[0], write.sel[ElemIndexW-1:0]})] = 1'b1;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BeatW:0] next_row(input logic bank, input logic [BeatW-1:0] addr);
    if (addr == BeatW'(NumBeats - 1)) return {!bank, BeatW'(0)};
    return {bank, addr + 1'b1};
  endfunction

  logic run;
  assign run = ctrl_i.enable && ready_i;

  // ===========================================================================
  // Table rows
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Row requests
  // ---------------------------------------------------------------------------
  logic next_bank_q;
  logic [BeatW-1:0] next_addr_q;
  logic epoch_q;
  logic [CreditW-1:0] credits_q;
  gdb_scrub_req_t req_q;
  logic send;
  logic hold_q, hold_start, hold_end;
  logic revisit_q;
  logic row_valid_q, row_bank_q;
  logic [BeatW-1:0] row_addr_q;

  assign send = run && !hold_q && (credits_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bank_q <= 1'b0;
      next_addr_q <= '0;
      epoch_q     <= 1'b0;
      credits_q   <= CreditW'(ScrubQueueDepth);
      req_q       <= '0;
    end else begin
      credits_q <= credits_q - CreditW'(send) + CreditW'(rsp_i.valid);
      req_q     <= '0;
      if (send) begin
        req_q.valid <= 1'b1;
        req_q.epoch <= epoch_q;
        req_q.bank  <= next_bank_q;
        req_q.addr  <= next_addr_q;
        req_q.gap   <= ctrl_i.gap;
      end

      // Requests in flight are dropped when a row is held
      if (hold_start) begin
        epoch_q <= !epoch_q;
        {next_bank_q, next_addr_q} <= next_row(row_bank_q, row_addr_q);
      end else if (hold_end && revisit_q) begin
        {next_bank_q, next_addr_q} <= {row_bank_q, row_addr_q};
      end else if (send) begin
        {next_bank_q, next_addr_q} <= next_row(next_bank_q, next_addr_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row capture and decode
  // ---------------------------------------------------------------------------
  logic take;
  gdb_tbl_wr_t tbl_prev_q;
  logic [NumPipes-1:0][MapCodeW-1:0] row_map_q;
  logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] row_wgt_q;
  logic [NumPipes-1:0][MapDataW-1:0] map_data;
  logic [NumPipes-1:0][NumElem-1:0][WgtDataW-1:0] wgt_data;
  logic [NumWords-1:0] word_sec, word_ded;
  logic [NumWords-1:0] stale_q, hit_now;

  assign take = rsp_i.valid && (rsp_i.epoch == epoch_q) && !hold_q && !hold_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_bank_q  <= 1'b0;
      row_addr_q  <= '0;
      tbl_prev_q  <= '0;
    end else begin
      row_valid_q <= take;
      tbl_prev_q  <= tbl_i;
      if (take) begin
        row_bank_q <= rsp_i.bank;
        row_addr_q <= rsp_i.addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      row_map_q <= rsp_i.map;
      row_wgt_q <= rsp_i.wgt;
    end
  end

  for (genvar q = 0; q < NumPipes; q++) begin : g_map_dec
    gdb_secded_dec #(
        .DataW(MapDataW)
    ) u_dec (
        .code_i(row_map_q[q]),
        .data_o(map_data[q]),
        .sec_o (word_sec[q]),
        .ded_o (word_ded[q])
    );

    for (genvar e = 0; e < NumElem; e++) begin : g_wgt_dec
      gdb_secded_dec #(
          .DataW(WgtDataW)
      ) u_dec (
          .code_i(row_wgt_q[q][e]),
          .data_o(wgt_data[q][e]),
          .sec_o (word_sec[NumPipes+q*NumElem+e]),
          .ded_o (word_ded[NumPipes+q*NumElem+e])
      );
    end
  end

  // Table writes after the read make a word stale: the reads of the cycle
  // before capture and of the capture cycle already count
  assign hit_now = row_hits(tbl_i, row_bank_q, row_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (take) begin
      stale_q <= row_hits(tbl_prev_q, rsp_i.bank, rsp_i.addr) |
          row_hits(tbl_i, rsp_i.bank, rsp_i.addr);
    end else begin
      stale_q <= stale_q | hit_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold and write-back of corrected words
  // ---------------------------------------------------------------------------
  logic [NumWords-1:0] pending_q, pending_live;
  logic wb_valid_q, wb_grant, wb_drop;
  logic [WordW-1:0] wb_word_q, pick;
  logic [TblDataW-1:0] wb_code_q;
  logic [1:0] wb_out_q;
  logic pick_valid;
  logic [MapCodeW-1:0] pick_map_code;
  logic [WgtCodeW-1:0] pick_wgt_code;

  assign hold_start = row_valid_q && (|word_sec);
  assign pending_live = pending_q & ~hit_now;
  assign wb_drop = wb_valid_q && hit_now[wb_word_q];
  assign wb_grant = wb_valid_q && !tbl_i.valid;
  assign hold_end = hold_q && (pending_q == '0) && !wb_valid_q && (wb_out_q == '0);

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (!pick_valid && pending_live[w]) begin
        pick_valid = 1'b1;
        pick = WordW'(w);
      end
    end
  end

  gdb_secded_enc #(
      .DataW(MapDataW)
  ) u_map_enc (
      .data_i(map_data[word_pipe(pick)]),
      .code_o(pick_map_code)
  );

  gdb_secded_enc #(
      .DataW(WgtDataW)
  ) u_wgt_enc (
      .data_i(wgt_data[word_pipe(pick)][word_elem(pick)]),
      .code_o(pick_wgt_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      pending_q  <= '0;
      revisit_q  <= 1'b0;
      wb_valid_q <= 1'b0;
      wb_out_q   <= '0;
    end else begin
      wb_out_q <= wb_out_q + 2'(wb_grant) - 2'(rsp_i.wb_done || rsp_i.wb_dropped);

      if (hold_start) begin
        hold_q    <= 1'b1;
        pending_q <= word_sec & ~(stale_q | hit_now);
        revisit_q <= |(word_sec & (stale_q | hit_now));
      end else if (hold_q) begin
        pending_q <= pending_live;
        if ((pending_q & hit_now) != '0 || wb_drop || rsp_i.wb_dropped) begin
          revisit_q <= 1'b1;
        end
        if (wb_grant || wb_drop) begin
          wb_valid_q <= 1'b0;
        end else if (!wb_valid_q && pick_valid) begin
          wb_valid_q <= 1'b1;
          pending_q[pick] <= 1'b0;
        end
        if (hold_end) begin
          hold_q    <= 1'b0;
          revisit_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_word_q <= '0;
    end else if (hold_q && !wb_valid_q && pick_valid) begin
      wb_word_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_q && !wb_valid_q && pick_valid) begin
      wb_code_q <= word_is_map(pick) ? TblDataW'(pick_map_code) : TblDataW'(pick_wgt_code);
    end
  end

  always_comb begin
    tbl_o        = '0;
    tbl_o.valid  = wb_valid_q && !wb_drop;
    tbl_o.target = word_is_map(wb_word_q) ? TblMap : TblWgt;
    tbl_o.bank   = row_bank_q;
    tbl_o.addr   = TblAddrW'({row_addr_q, word_pipe(wb_word_q)});
    tbl_o.sel    = TblSelW'(word_elem(wb_word_q));
    tbl_o.data   = wb_code_q;
  end

  // The mark leaves with the write-back through the table port register
  logic wb_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_mark_q <= 1'b0;
    end else begin
      wb_mark_q <= wb_grant;
    end
  end

  always_comb begin
    req_o    = req_q;
    req_o.wb = wb_mark_q;
  end

  // ---------------------------------------------------------------------------
  // Uncorrectable words, once per visit
  // ---------------------------------------------------------------------------
  logic again_q, again_bank_q, again_match;
  logic [BeatW-1:0] again_addr_q;
  logic [NumWords-1:0] ded_live;

  assign again_match = again_q && (again_bank_q == row_bank_q) && (again_addr_q == row_addr_q);
  assign ded_live = (row_valid_q && !again_match) ? word_ded : '0;

  // A row visited again after a dropped write-back reports its uncorrectable
  // words only at its first visit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      again_q      <= 1'b0;
      again_bank_q <= 1'b0;
      again_addr_q <= '0;
    end else if (hold_end && revisit_q) begin
      again_q      <= 1'b1;
      again_bank_q <= row_bank_q;
      again_addr_q <= row_addr_q;
    end else if (row_valid_q && again_match) begin
      again_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Slot shadow
  // ===========================================================================
  logic sh_next_bank_q;
  logic [ShadowAddrW-1:0] sh_next_addr_q;
  logic [ScrubGapW-1:0] sh_gap_q;
  logic sh_free, sh_read, sh_write;
  logic sh_rvalid_q, sh_rbank_q;
  logic [ShadowAddrW-1:0] sh_raddr_q;
  logic sh_take, sh_sec, sh_ded, sh_hold_start, sh_wait_start, sh_catch;
  logic [ShadowDataW-1:0] sh_data;
  logic [ShadowCodeW-1:0] sh_code;
  logic sh_hold_q, sh_wait_q, sh_stale_q, sh_hit, sh_drop;
  logic sh_wb_bank_q;
  logic [ShadowAddrW-1:0] sh_wb_addr_q;
  logic [ShadowCodeW-1:0] sh_wb_code_q;

  // ---------------------------------------------------------------------------
  // Word reads in cycles the command leaves free
  // ---------------------------------------------------------------------------
  assign sh_free = run && !cmd_req_i && !sh_hold_q && !sh_wait_q;
  assign sh_read = sh_free && (sh_gap_q == '0);

  gdb_secded_dec #(
      .DataW(ShadowDataW)
  ) u_sh_dec (
      .code_i(shadow_rdata_i),
      .data_o(sh_data),
      .sec_o (sh_sec),
      .ded_o (sh_ded)
  );

  gdb_secded_enc #(
      .DataW(ShadowDataW)
  ) u_sh_enc (
      .data_i(sh_data),
      .code_o(sh_code)
  );

  assign sh_take = sh_rvalid_q && !sh_hold_q && !sh_wait_q;
  assign sh_hold_start = sh_take && sh_sec;
  assign sh_wait_start = sh_take && sh_ded;
  assign sh_catch = sh_hold_start || sh_wait_start;
  assign sh_hit = cmd_req_i && cmd_we_i && (cmd_bank_i == sh_wb_bank_q) &&
                  (cmd_addr_i == sh_wb_addr_q);
  assign sh_drop = sh_hold_q && (sh_stale_q || sh_hit);
  assign sh_write = sh_hold_q && !sh_drop && !cmd_req_i;

  // ---------------------------------------------------------------------------
  // Rebuild of an uncorrectable word from the slot's map word
  // ---------------------------------------------------------------------------
  // The walk waits at the word until the next visit of the slot's table row.
  // A map word that a table write reached after the row read waits for the
  // visit after, and an uncorrectable one leaves the word as it is.
  logic rebuild_match, rebuild_done, rebuild_write;
  logic [WordW-1:0] rebuild_word;
  // Only the valid and bin fields of the map word are used
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_map_word_t rebuild_map;
  /* verilator lint_on UNUSEDSIGNAL */
  gdb_shadow_t rebuild_shadow;
  logic [ShadowCodeW-1:0] rebuild_code;

  assign rebuild_word = WordW'(sh_wb_addr_q[0]);
  assign rebuild_match = sh_wait_q && row_valid_q && (row_bank_q == sh_wb_bank_q) &&
                         (row_addr_q == BeatW'(sh_wb_addr_q[ShadowAddrW-1:1]));
  assign rebuild_done = rebuild_match && !stale_q[rebuild_word] && !hit_now[rebuild_word];
  assign rebuild_write = rebuild_done && !word_ded[rebuild_word];
  assign rebuild_map = gdb_map_word_t'(map_data[sh_wb_addr_q[0]]);
  assign rebuild_shadow = '{pad: '0, valid: rebuild_map.valid, bin: rebuild_map.bin};

  gdb_secded_enc #(
      .DataW(ShadowDataW)
  ) u_rebuild_enc (
      .data_i(rebuild_shadow),
      .code_o(rebuild_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_next_bank_q <= 1'b0;
      sh_next_addr_q <= '0;
      sh_gap_q       <= '0;
      sh_rvalid_q    <= 1'b0;
      sh_hold_q      <= 1'b0;
      sh_wait_q      <= 1'b0;
    end else begin
      sh_rvalid_q <= sh_read;
      if (sh_read) begin
        sh_gap_q <= ctrl_i.gap;
      end else if (sh_free) begin
        sh_gap_q <= sh_gap_q - 1'b1;
      end

      // The read issued in the cycle a word is held is dropped with the hold
      if (sh_catch) begin
        sh_hold_q <= sh_sec;
        sh_wait_q <= sh_ded;
        {sh_next_bank_q, sh_next_addr_q} <= {sh_rbank_q, sh_raddr_q} + 1'b1;
      end else if (rebuild_done) begin
        sh_wait_q <= 1'b0;
        sh_hold_q <= rebuild_write;
      end else if (sh_drop) begin
        sh_hold_q <= 1'b0;
        {sh_next_bank_q, sh_next_addr_q} <= {sh_wb_bank_q, sh_wb_addr_q};
      end else if (sh_write) begin
        sh_hold_q <= 1'b0;
      end else if (sh_read) begin
        {sh_next_bank_q, sh_next_addr_q} <= {sh_next_bank_q, sh_next_addr_q} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_rbank_q   <= 1'b0;
      sh_raddr_q   <= '0;
      sh_wb_bank_q <= 1'b0;
      sh_wb_addr_q <= '0;
    end else begin
      if (sh_read) begin
        sh_rbank_q <= sh_next_bank_q;
        sh_raddr_q <= sh_next_addr_q;
      end
      if (sh_catch) begin
        sh_wb_bank_q <= sh_rbank_q;
        sh_wb_addr_q <= sh_raddr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sh_hold_start) begin
      sh_wb_code_q <= sh_code;
    end else if (rebuild_write) begin
      sh_wb_code_q <= rebuild_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_stale_q <= 1'b0;
    end else if (sh_catch) begin
      sh_stale_q <= cmd_req_i && cmd_we_i && (cmd_bank_i == sh_rbank_q) &&
                    (cmd_addr_i == sh_raddr_q);
    end else begin
      sh_stale_q <= sh_stale_q || sh_hit;
    end
  end

  assign shadow_req_o = sh_read || sh_write;
  assign shadow_we_o = sh_write;
  assign shadow_bank_o = sh_write ? sh_wb_bank_q : sh_next_bank_q;
  assign shadow_addr_o = sh_write ? sh_wb_addr_q : sh_next_addr_q;
  assign shadow_wdata_o = sh_wb_code_q;

  // ===========================================================================
  // Events and the log
  // ===========================================================================
  gdb_scrub_evt_t evt_d, evt_q;
  gdb_scrub_log_t log_d, log_q;
  logic sh_ded_live;

  // A word visited again after a dropped write-back holds what the command
  // wrote, so it is reported as at any visit
  assign sh_ded_live = sh_take && sh_ded;

  always_comb begin
    evt_d     = '0;
    evt_d.sec = 6'(rsp_i.wb_done) + 6'(sh_write);
    evt_d.ded = 6'(unsigned'($countones(ded_live))) + 6'(sh_ded_live);
  end

  // First word of the cycle: table row in word order, then the shadow
  always_comb begin
    log_d = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (!log_d.valid && ded_live[w]) begin
        log_d.valid = 1'b1;
        log_d.kind  = word_is_map(WordW'(w)) ? ScrubMap : ScrubWgt;
        log_d.bank  = row_bank_q;
        log_d.slot  = {row_addr_q, word_pipe(WordW'(w))};
        log_d.elem  = ElemFieldW'(word_elem(WordW'(w)));
      end
    end
    if (!log_d.valid && sh_ded_live) begin
      log_d.valid = 1'b1;
      log_d.kind  = ScrubShadow;
      log_d.bank  = sh_rbank_q;
      log_d.slot  = SlotW'(sh_raddr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      log_q <= '0;
    end else begin
      evt_q <= evt_d;
      log_q <= log_d;
    end
  end

  assign evt_o = evt_q;
  assign log_o = log_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic exp_bank_q;
  logic [BeatW-1:0] exp_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_bank_q <= 1'b0;
      exp_addr_q <= '0;
    end else if (hold_start) begin
      {exp_bank_q, exp_addr_q} <= next_row(row_bank_q, row_addr_q);
    end else if (hold_end && revisit_q) begin
      {exp_bank_q, exp_addr_q} <= {row_bank_q, row_addr_q};
    end else if (take) begin
      {exp_bank_q, exp_addr_q} <= next_row(rsp_i.bank, rsp_i.addr);
    end
  end

  `GDB_ASSERT(RowsInOrder, take |-> rsp_i.bank == exp_bank_q && rsp_i.addr == exp_addr_q, clk_i,
              rst_ni)
  `GDB_ASSERT(CreditsBounded, credits_q <= CreditW'(ScrubQueueDepth), clk_i, rst_ni)
  `GDB_ASSERT(CreditReturned, rsp_i.valid |-> credits_q < CreditW'(ScrubQueueDepth), clk_i, rst_ni)
  `GDB_ASSERT(NoRowInHold, hold_q |-> !row_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(WriteBackResults, wb_out_q <= 2'd2, clk_i, rst_ni)
  `GDB_ASSERT(ResultExpected, rsp_i.wb_done || rsp_i.wb_dropped |-> wb_out_q != '0, clk_i, rst_ni)
  `GDB_ASSERT(WriteBackLast, wb_valid_q && tbl_i.valid |=> !req_o.wb, clk_i, rst_ni)
  `GDB_ASSERT(GrantNotDropped, !(wb_grant && wb_drop), clk_i, rst_ni)
  `GDB_ASSERT(ShadowYields, shadow_req_o |-> !cmd_req_i, clk_i, rst_ni)
  `GDB_ASSERT(WaitOrHold, !(sh_wait_q && sh_hold_q), clk_i, rst_ni)
  `GDB_ASSERT(NoShadowAccessInWait, sh_wait_q |-> !shadow_req_o, clk_i, rst_ni)
  `GDB_ASSERT(WaitEndsAtRow, sh_wait_q && !rebuild_match |=> sh_wait_q, clk_i, rst_ni)
  `GDB_ASSERT(WaitedWordHeld, sh_wait_q |=> $stable({sh_wb_bank_q, sh_wb_addr_q}), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(EvtKnown, evt_o, clk_i, rst_ni)

endmodule
