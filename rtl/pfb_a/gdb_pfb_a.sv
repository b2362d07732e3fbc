// -----------------------------------------------------------------------------
// gdb_pfb_a.sv : analysis polyphase filter for four element groups
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_a
  import gdb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          enable_i,
    input  logic          vec_valid_i,
    input  gdb_vec_t      vec_i,
    // Only the analysis coefficient target of the table port is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_tbl_wr_t   tbl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          out_valid_o,
    output gdb_lane4_t    out_o,
    output gdb_pfba_evt_t evt_o
);

  localparam int unsigned BankW = $clog2(PfbABanks);
  localparam int unsigned BlockW = $clog2(PfbABanks / 2) + 1;
  localparam int unsigned BranchW = $clog2(UserK);
  localparam int unsigned CountW = ElemW + BranchW;
  localparam int unsigned HistAddrW = ElemW + SampleW;
  localparam int unsigned HistDepth = 1 << HistAddrW;
  localparam int unsigned WordW = NumGroups * unsigned'($bits(gdb_cplx16_t));
  localparam int unsigned NumPairs = PfbABanks / 2;
  localparam int unsigned TapW = $clog2(NumPairs);
  localparam int unsigned PairW = $clog2(NumPairs);
  localparam int unsigned CoefRowW = $clog2(UserK);
  localparam int unsigned TapSelW = $clog2(UserTaps);
  localparam int unsigned MacLat = 4;

  localparam logic [BankW-1:0] LastBank = BankW'(PfbABanks - 1);
  localparam logic [BlockW-1:0] BlockMax = '1;
  localparam logic [SampleW-1:0] LastSample = SampleW'(SamplesPerStep - 1);

  typedef gdb_cplx16_t [NumGroups-1:0] hist_word_t;

  // ---------------------------------------------------------------------------
  // History write
  // ---------------------------------------------------------------------------
  logic                      acq_q;
  logic                      accept;
  logic                      wr_busy_q;
  logic        [  ElemW-1:0] wr_word_q;
  logic        [SampleW-1:0] wr_off_q;
  gdb_cplx16_t [NumElem-1:0] wr_data_q;
  logic        [  BankW-1:0] wr_bank_q;
  logic        [ BlockW-1:0] blocks_q;
  gdb_stag_t                 step_tag_q;
  logic                      block_done;
  hist_word_t                wr_word_data;

  assign accept     = enable_i && vec_valid_i && (vec_i.start || acq_q);
  assign block_done = wr_busy_q && (wr_word_q == '1) && (wr_off_q == LastSample);

  for (genvar g = 0; g < NumGroups; g++) begin : g_wr_word
    assign wr_word_data[g] = wr_data_q[ElemPerGroup*g+int'(wr_word_q)];
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      wr_data_q <= vec_i.data;
    end
  end

  // A new acquisition keeps the bank of the unfinished block, so it never
  // writes a bank that a step still in progress reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_q      <= 1'b0;
      wr_busy_q  <= 1'b0;
      wr_word_q  <= '0;
      wr_off_q   <= '0;
      wr_bank_q  <= '0;
      blocks_q   <= '0;
      step_tag_q <= '0;
    end else if (!enable_i) begin
      acq_q     <= 1'b0;
      wr_busy_q <= 1'b0;
      wr_word_q <= '0;
    end else begin
      if (accept) begin
        acq_q     <= 1'b1;
        wr_busy_q <= 1'b1;
        wr_word_q <= '0;
        wr_off_q  <= vec_i.tag.sample;
        if (vec_i.start) begin
          blocks_q <= '0;
        end
        if (vec_i.tag.sample == '0) begin
          step_tag_q.cal   <= vec_i.tag.cal;
          step_tag_q.start <= vec_i.start;
          step_tag_q.frame <= vec_i.tag.frame;
          step_tag_q.step  <= vec_i.tag.step;
        end
      end else if (wr_busy_q) begin
        wr_word_q <= wr_word_q + 1'b1;
        wr_busy_q <= (wr_word_q != '1);
      end
      if (block_done) begin
        wr_bank_q <= (wr_bank_q == LastBank) ? '0 : wr_bank_q + 1'b1;
        blocks_q  <= (blocks_q == BlockMax) ? BlockMax : blocks_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step trigger
  // ---------------------------------------------------------------------------
  logic                   trig_q;
  logic      [ BankW-1:0] trig_bank_q;
  logic      [BlockW-1:0] trig_block_q;
  gdb_stag_t              trig_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q       <= 1'b0;
      trig_bank_q  <= '0;
      trig_block_q <= '0;
      trig_tag_q   <= '0;
    end else begin
      trig_q <= enable_i && block_done;
      if (block_done) begin
        trig_bank_q  <= wr_bank_q;
        trig_block_q <= blocks_q;
        trig_tag_q   <= step_tag_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank rotation of the step
  // ---------------------------------------------------------------------------
  // Tap t of half h reads bank (B - 2t - h) mod PfbABanks. With B' = B - h, that
  // is pair (J - t) mod NumPairs with J = B' / 2, on the bank of parity B'[0]. The one
  // pair with no tap is packed out, so slot k takes pair k or k + 1.
  logic [1:0] par_d, par_q;
  logic [1:0][PfbABanks-1:0] rd_en_d, rd_en_q;
  logic [1:0][UserTaps-1:0] next_d, next_q;
  logic [1:0][UserTaps-1:0] tap_ok_d, tap_ok_q;
  logic [1:0][UserTaps-1:0][TapW-1:0] tap_d, tap_q;

  always_comb begin
    logic [BankW-1:0] base;
    logic [PairW-1:0] half_pair;
    logic [PairW-1:0] idle_pair;
    logic [PairW-1:0] pair;
    logic [  PairW:0] diff;
    logic [ TapW-1:0] tap;
    for (int unsigned h = 0; h < 2; h++) begin
      if (h == 0) begin
        base = trig_bank_q;
      end else begin
        base = (trig_bank_q == '0) ? LastBank : trig_bank_q - 1'b1;
      end
      half_pair = base[BankW-1:1];
      idle_pair = (half_pair == PairW'(NumPairs - 1)) ? '0 : half_pair + 1'b1;
      par_d[h]  = base[0];
      for (int unsigned b = 0; b < PfbABanks; b++) begin
        rd_en_d[h][b] = (base[0] == b[0]) && (PairW'(b >> 1) != idle_pair);
      end
      for (int unsigned k = 0; k < UserTaps; k++) begin
        next_d[h][k] = (PairW'(k) >= idle_pair);
        pair = PairW'(k) + PairW'(next_d[h][k]);
        diff = {1'b0, half_pair} - {1'b0, pair};
        if (diff[PairW]) begin
          tap = TapW'(diff + (PairW + 1)'(NumPairs));
        end else begin
          tap = TapW'(diff);
        end
        tap_d[h][k]    = tap;
        tap_ok_d[h][k] = (trig_block_q >= {tap, 1'(h)});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_q    <= '0;
      rd_en_q  <= '0;
      next_q   <= '0;
      tap_ok_q <= '0;
      tap_q    <= '0;
    end else if (trig_q) begin
      par_q    <= par_d;
      rd_en_q  <= rd_en_d;
      next_q   <= next_d;
      tap_ok_q <= tap_ok_d;
      tap_q    <= tap_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Branch sequencer
  // ---------------------------------------------------------------------------
  logic                    run_q;
  logic      [ CountW-1:0] count_q;
  gdb_stag_t               run_tag_q;
  logic      [  ElemW-1:0] run_elem;
  logic      [BranchW-1:0] run_branch;
  logic                    run_half;

  assign run_elem   = count_q[CountW-1:BranchW];
  assign run_branch = count_q[BranchW-1:0];
  assign run_half   = run_branch[BranchW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      count_q   <= '0;
      run_tag_q <= '0;
    end else if (!enable_i) begin
      run_q   <= 1'b0;
      count_q <= '0;
    end else if (trig_q) begin
      run_q     <= 1'b1;
      count_q   <= '0;
      run_tag_q <= trig_tag_q;
    end else if (run_q) begin
      run_q   <= (count_q != '1);
      count_q <= count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // History banks
  // ---------------------------------------------------------------------------
  logic [PfbABanks-1:0]            bank_rd;
  logic [PfbABanks-1:0]            bank_wr;
  logic [PfbABanks-1:0][WordW-1:0] bank_rdata;
  logic [HistAddrW-1:0]            rd_addr;
  logic [HistAddrW-1:0]            wr_addr;

  assign rd_addr = {run_elem, run_branch[SampleW-1:0]};
  assign wr_addr = {wr_word_q, wr_off_q};

  for (genvar b = 0; b < PfbABanks; b++) begin : g_bank
    localparam logic [BankW-1:0] Bank = b;

    assign bank_rd[b] = run_q && rd_en_q[run_half][b];
    assign bank_wr[b] = wr_busy_q && (wr_bank_q == Bank);

    gdb_ram_sp #(
        .Depth(HistDepth),
        .Width(WordW)
    ) u_hist (
        .clk_i  (clk_i),
        .req_i  (bank_rd[b] || bank_wr[b]),
        .we_i   (bank_wr[b]),
        .addr_i (bank_wr[b] ? wr_addr : rd_addr),
        .wdata_i(WordW'(wr_word_data)),
        .rdata_o(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Coefficient store
  // ---------------------------------------------------------------------------
  logic                           coef_load;
  logic                           coef_load_q;
  logic [ TapSelW-1:0]            coef_tap_q;
  logic [CoefRowW-1:0]            coef_row_q;
  logic [   CoefW-1:0]            coef_data_q;
  logic [UserTaps-1:0][CoefW-1:0] coef_rdata;

  assign coef_load = tbl_i.valid && (tbl_i.target == TblPfbA) &&
      (tbl_i.addr < TblAddrW'(UserCoefs));

  // The table port is registered here, so it reaches this unit with one load
  // per bit. Loads run only while the datapath is disabled, so the cycle is
  // not seen. Row r of tap t holds h[UserK t + p(r)], so the load index n maps
  // to row (SamplesPerStep - 1 - n) mod UserK.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_load_q <= 1'b0;
    end else begin
      coef_load_q <= coef_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coef_load) begin
      coef_tap_q  <= tbl_i.addr[CoefRowW+:TapSelW];
      coef_row_q  <= CoefRowW'(SamplesPerStep - 1) - tbl_i.addr[CoefRowW-1:0];
      coef_data_q <= tbl_i.data[CoefW-1:0];
    end
  end

  for (genvar t = 0; t < UserTaps; t++) begin : g_coef
    localparam logic [TapSelW-1:0] Tap = t;
    logic coef_wr;

    assign coef_wr = coef_load_q && (coef_tap_q == Tap);

    // Macros in every configuration, to keep the reduced tables out of flops
    gdb_ram_sp #(
        .Depth  (UserK),
        .Width  (CoefW),
        .OnMacro(1'b1)
    ) u_coef (
        .clk_i  (clk_i),
        .req_i  (coef_wr || run_q),
        .we_i   (coef_wr),
        .addr_i (coef_wr ? coef_row_q : run_branch),
        .wdata_i(coef_data_q),
        .rdata_o(coef_rdata[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  logic               rd_valid_q;
  logic [  ElemW-1:0] rd_elem_q;
  logic [BranchW-1:0] rd_branch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_elem_q   <= '0;
      rd_branch_q <= '0;
    end else begin
      rd_valid_q  <= run_q && enable_i;
      rd_elem_q   <= run_elem;
      rd_branch_q <= run_branch;
    end
  end

  // ---------------------------------------------------------------------------
  // Tap select
  // ---------------------------------------------------------------------------
  logic                                 rd_half;
  hist_word_t [NumPairs-1:0]            pair_data;
  hist_word_t [UserTaps-1:0]            slot_data;
  logic       [UserTaps-1:0][CoefW-1:0] slot_coef;

  assign rd_half = rd_branch_q[BranchW-1];

  for (genvar j = 0; j < NumPairs; j++) begin : g_pair
    assign pair_data[j] = hist_word_t'(par_q[rd_half] ? bank_rdata[2*j+1] : bank_rdata[2*j]);
  end

  for (genvar k = 0; k < UserTaps; k++) begin : g_slot
    assign slot_data[k] = next_q[rd_half][k] ? pair_data[k+1] : pair_data[k];
    assign slot_coef[k] = tap_ok_q[rd_half][k] ? coef_rdata[tap_q[rd_half][k]] : '0;
  end

  logic                                 sel_valid_q;
  logic       [   ElemW-1:0]            sel_elem_q;
  logic       [ BranchW-1:0]            sel_branch_q;
  hist_word_t [UserTaps-1:0]            sel_data_q;
  logic       [UserTaps-1:0][CoefW-1:0] sel_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q  <= 1'b0;
      sel_elem_q   <= '0;
      sel_branch_q <= '0;
    end else begin
      sel_valid_q  <= rd_valid_q && enable_i;
      sel_elem_q   <= rd_elem_q;
      sel_branch_q <= rd_branch_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sel_data_q <= slot_data;
    sel_coef_q <= slot_coef;
  end

  // ---------------------------------------------------------------------------
  // Filter arithmetic
  // ---------------------------------------------------------------------------
  gdb_cplx18_t [NumGroups-1:0]      mac_data;
  logic        [NumGroups-1:0][1:0] mac_sat;

  for (genvar g = 0; g < NumGroups; g++) begin : g_mac
    gdb_cplx16_t [UserTaps-1:0] group_data;

    for (genvar k = 0; k < UserTaps; k++) begin : g_tap
      assign group_data[k] = sel_data_q[k][g];
    end

    gdb_pfb_a_mac u_mac (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(sel_valid_q),
        .in_data_i (group_data),
        .in_coef_i (sel_coef_q),
        .out_data_o(mac_data[g]),
        .out_sat_o (mac_sat[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  logic [MacLat-1:0]              pipe_valid_q;
  logic [MacLat-1:0][  ElemW-1:0] pipe_elem_q;
  logic [MacLat-1:0][BranchW-1:0] pipe_branch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q  <= '0;
      pipe_elem_q   <= '0;
      pipe_branch_q <= '0;
    end else begin
      pipe_valid_q <= enable_i ? {pipe_valid_q[MacLat-2:0], sel_valid_q} : '0;
      pipe_elem_q[0] <= sel_elem_q;
      pipe_branch_q[0] <= sel_branch_q;
      for (int unsigned s = 1; s < MacLat; s++) begin
        pipe_elem_q[s]   <= pipe_elem_q[s-1];
        pipe_branch_q[s] <= pipe_branch_q[s-1];
      end
    end
  end

  logic [3:0] sat_sum;

  always_comb begin
    sat_sum = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      sat_sum = sat_sum + 4'(mac_sat[g][0]) + 4'(mac_sat[g][1]);
    end
  end

  assign out_valid_o = pipe_valid_q[MacLat-1];
  assign out_o.tag   = run_tag_q;
  assign out_o.elem  = pipe_elem_q[MacLat-1];
  assign out_o.index = pipe_branch_q[MacLat-1];
  assign out_o.data  = mac_data;
  assign evt_o.sat   = out_valid_o ? sat_sum : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(NoReadOnWriteBank, (bank_rd & bank_wr) == '0, clk_i, rst_ni)
  `GDB_ASSERT(UserTapsReads, run_q |-> $countones(bank_rd) == int'(UserTaps), clk_i, rst_ni)
  `GDB_ASSERT(TriggerWhenIdle, trig_q |-> !run_q, clk_i, rst_ni)
  `GDB_ASSERT(AcceptWhenIdle, accept |-> !wr_busy_q, clk_i, rst_ni)
  `GDB_ASSERT(SamplesInOrder, accept && !vec_i.start |-> vec_i.tag.sample == wr_off_q + 1'b1,
              clk_i, rst_ni)
  `GDB_ASSERT(StartOnSampleZero, accept && vec_i.start |-> vec_i.tag.sample == '0, clk_i, rst_ni)
  `GDB_ASSERT(NoLoadWhileRunning, coef_load || coef_load_q |-> !run_q, clk_i, rst_ni)
  `GDB_ASSERT(OutContiguous,
              out_valid_o && !(out_o.elem == '1 && out_o.index == '1) |=> out_valid_o || !enable_i,
              clk_i, rst_ni)
  `GDB_ASSERT(OutInOrder, out_valid_o && $past(out_valid_o) |-> {out_o.elem, out_o.index} == $past
                          ({out_o.elem, out_o.index}) + 1'b1, clk_i, rst_ni)
  `GDB_ASSERT(StepStartsAtZero, out_valid_o && !$past(out_valid_o)
                                |-> out_o.elem == '0 && out_o.index == '0, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
