// -----------------------------------------------------------------------------
// gdb_pfb_s_core.sv : synthesis history, coefficients and feeder output
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_s_core
  import gdb_pkg::*;
  import gdb_pfb_s_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           enable_i,
    input  logic                                           in_valid_i,
    input  gdb_pair_t                                      in_i,
    // Only the coefficient fields of a table write are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_tbl_wr_t                                    tbl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                           read_valid_o,
    output logic           [     PfbSBankW-1:0]            read_bank_o,
    output logic           [      PfbSTaps-1:0]            read_tap_en_o,
    output gdb_pfbs_word_t [PfbSTransforms-1:0]            hist_o,
    output logic           [      PfbSTaps-1:0][CoefW-1:0] coef_o,
    input  logic                                           tap_valid_i,
    input  logic           [               1:0]            sum_valid_i,
    input  logic           [               1:0]            sum_sat_i,
    input  gdb_cplx16_t                                    sample_i,
    output logic                                           feed_tvalid_o,
    input  logic                                           feed_tready_i,
    output logic           [    FeedTdataW-1:0]            feed_tdata_o,
    output logic           [    FeedTuserW-1:0]            feed_tuser_o,
    output logic                                           feed_tlast_o,
    output gdb_pfbs_evt_t                                  evt_o
);

  localparam int unsigned NumBanks = PfbSTransforms;
  localparam int unsigned HistW = $bits(gdb_pfbs_word_t);
  localparam int unsigned FeedWordW = $bits(gdb_feed_word_t);
  localparam int unsigned FifoCntW = $clog2(FeedFifoDepth + 1);
  localparam logic [PfbSAddrW-1:0] LastIndex = PfbSAddrW'(FeedHop - 1);

  // RAM read, tap register, then the six stages of the sum
  localparam int unsigned SideLat = 8;

  logic flush;
  assign flush = !enable_i;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic in_valid_q;
  gdb_pair_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= enable_i && in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_q <= in_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Transform bookkeeping
  // ---------------------------------------------------------------------------
  logic [PfbSBankW-1:0] wbank_q;
  logic [PfbSFillW-1:0] fill_q;
  logic [PfbSAddrW-1:0] expect_q;
  logic start_seen_q;

  logic done;
  logic start_now;
  logic [PfbSFillW-1:0] fill_next;

  assign done      = in_valid_q && (in_q.index == LastIndex);
  assign start_now = start_seen_q || in_q.tag.start;

  // Taps from before the acquisition start read as zero
  always_comb begin
    if (start_now) fill_next = PfbSFillW'(1);
    else if (fill_q == PfbSFillW'(PfbSTaps)) fill_next = fill_q;
    else fill_next = fill_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbank_q      <= '0;
      fill_q       <= '0;
      expect_q     <= '0;
      start_seen_q <= 1'b0;
    end else if (!enable_i) begin
      wbank_q      <= '0;
      fill_q       <= '0;
      expect_q     <= '0;
      start_seen_q <= 1'b0;
    end else if (in_valid_q) begin
      expect_q <= in_q.index + 1'b1;
      if (done) begin
        wbank_q      <= (wbank_q == PfbSBankW'(NumBanks - 1)) ? '0 : wbank_q + 1'b1;
        fill_q       <= fill_next;
        start_seen_q <= 1'b0;
      end else begin
        start_seen_q <= start_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequencer
  // ---------------------------------------------------------------------------
  logic busy_q;
  logic [PfbSAddrW-1:0] count_q;
  logic [PfbSBankW-1:0] rbank_q;
  logic [PfbSTaps-1:0] tap_en_q;
  logic [NumBanks-1:0] rd_en_q;
  logic [FeedTuserW-1:0] user_q;

  logic last;
  logic [PfbSTaps-1:0] tap_en_next;
  logic [NumBanks-1:0] rd_en_next;

  assign last = busy_q && (count_q == LastIndex);

  // Bank b holds tap (wbank - b) mod 26 of the new step
  always_comb begin
    for (int unsigned j = 0; j < PfbSTaps; j++) begin
      tap_en_next[j] = PfbSFillW'(j) < fill_next;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic [PfbSBankW-1:0] age;
      age = (wbank_q >= PfbSBankW'(b)) ? wbank_q - PfbSBankW'(b) :
                                         wbank_q + PfbSBankW'(NumBanks - b);
      rd_en_next[b] = age < fill_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      rd_en_q <= '0;
    end else if (!enable_i) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      rd_en_q <= '0;
    end else if (done) begin
      busy_q  <= 1'b1;
      count_q <= '0;
      rd_en_q <= rd_en_next;
    end else if (busy_q) begin
      busy_q  <= !last;
      count_q <= count_q + 1'b1;
      if (last) rd_en_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbank_q  <= '0;
      tap_en_q <= '0;
    end else if (done) begin
      rbank_q  <= wbank_q;
      tap_en_q <= tap_en_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done) begin
      user_q <= {in_q.tag.frame[7:0], in_q.tag.step};
    end
  end

  // ---------------------------------------------------------------------------
  // Transform history, one RAM per transform
  // ---------------------------------------------------------------------------
  logic [NumBanks-1:0] hist_wr;
  logic [NumBanks-1:0] hist_rd;
  gdb_pfbs_word_t [NumBanks-1:0] hist_rdata;
  gdb_pfbs_word_t hist_wdata;

  assign hist_wdata = '{upper: in_q.data[1], lower: in_q.data[0]};

  for (genvar b = 0; b < NumBanks; b++) begin : g_hist
    assign hist_wr[b] = in_valid_q && (wbank_q == PfbSBankW'(unsigned'(b)));
    assign hist_rd[b] = busy_q && rd_en_q[b];

    gdb_ram_sp #(
        .Depth(FeedHop),
        .Width(HistW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (hist_wr[b] || hist_rd[b]),
        .we_i   (hist_wr[b]),
        .addr_i (hist_wr[b] ? in_q.index : count_q),
        .wdata_i(hist_wdata),
        .rdata_o(hist_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Coefficients, bank j holds g[1024 j + n]
  // ---------------------------------------------------------------------------
  // A coefficient write crosses two registers: the first takes the table port
  // from gdb_cmd with one load per bit, the second holds one copy of address
  // and data per RAM, so no register drives more than one RAM's pins and the
  // table port itself fans out only inside gdb_cmd. Loads run only while the
  // datapath is disabled, so the two cycles are not seen.
  logic                                coef_in_en;
  logic                                coef_in_en_q;
  logic [PfbSBankW-1:0]                coef_in_bank_q;
  logic [PfbSAddrW-1:0]                coef_in_addr_q;
  logic [    CoefW-1:0]                coef_in_data_q;
  logic [ PfbSTaps-1:0]                coef_wr_q;
  logic [ PfbSTaps-1:0][PfbSAddrW-1:0] coef_addr_q;
  logic [ PfbSTaps-1:0][    CoefW-1:0] coef_data_q;
  logic [ PfbSTaps-1:0][    CoefW-1:0] coef_rdata;

  assign coef_in_en = tbl_i.valid && (tbl_i.target == TblPfbS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_in_en_q <= 1'b0;
    end else begin
      coef_in_en_q <= coef_in_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coef_in_en) begin
      coef_in_bank_q <= tbl_i.addr[PfbSAddrW+:PfbSBankW];
      coef_in_addr_q <= tbl_i.addr[PfbSAddrW-1:0];
      coef_in_data_q <= tbl_i.data[CoefW-1:0];
    end
  end

  for (genvar j = 0; j < PfbSTaps; j++) begin : g_coef
    logic coef_wr;

    assign coef_wr = coef_in_en_q && (coef_in_bank_q == PfbSBankW'(unsigned'(j)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coef_wr_q[j] <= 1'b0;
      end else begin
        coef_wr_q[j] <= coef_wr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (coef_wr) begin
        coef_addr_q[j] <= coef_in_addr_q;
        coef_data_q[j] <= coef_in_data_q;
      end
    end

    gdb_ram_sp #(
        .Depth(FeedHop),
        .Width(CoefW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (coef_wr_q[j] || busy_q),
        .we_i   (coef_wr_q[j]),
        .addr_i (coef_wr_q[j] ? coef_addr_q[j] : count_q),
        .wdata_i(coef_data_q[j]),
        .rdata_o(coef_rdata[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Read stage: step constants follow the read by one cycle
  // ---------------------------------------------------------------------------
  logic read_valid_q;
  logic [PfbSBankW-1:0] read_bank_q;
  logic [PfbSTaps-1:0] read_tap_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_bank_q   <= '0;
      read_tap_en_q <= '0;
    end else begin
      read_valid_q <= enable_i && busy_q;
      if (busy_q) begin
        read_bank_q   <= rbank_q;
        read_tap_en_q <= tap_en_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient register
  // ---------------------------------------------------------------------------
  logic [PfbSTaps-1:0][CoefW-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      coef_q <= coef_rdata;
    end
  end

  assign read_valid_o  = read_valid_q;
  assign read_bank_o   = read_bank_q;
  assign read_tap_en_o = read_tap_en_q;
  assign hist_o        = hist_rdata;
  assign coef_o        = coef_q;

  // ---------------------------------------------------------------------------
  // Sideband delay: last flag and TUSER
  // ---------------------------------------------------------------------------
  logic [SideLat-1:0] side_last_q;
  logic [SideLat-1:0][FeedTuserW-1:0] side_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_last_q <= '0;
    end else begin
      side_last_q <= {side_last_q[SideLat-2:0], last};
    end
  end

  always_ff @(posedge clk_i) begin
    side_user_q[0] <= user_q;
    for (int unsigned d = 1; d < SideLat; d++) begin
      side_user_q[d] <= side_user_q[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Feeder FIFO
  // ---------------------------------------------------------------------------
  logic push;
  logic fifo_ready;
  logic fifo_flush;
  logic held;
  logic stop_d, stop_q;
  gdb_feed_word_t fifo_in;
  gdb_feed_word_t fifo_out;
  logic [FifoCntW-1:0] fifo_count;

  assign push    = enable_i && !stop_q && sum_valid_i[0];
  assign fifo_in = '{last: side_last_q[SideLat-1], user: side_user_q[SideLat-1], data: sample_i};
  gdb_fifo #(
      .Depth(FeedFifoDepth),
      .Width(FeedWordW)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(feed_tvalid_o),
      .out_ready_i(feed_tready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign feed_tdata_o = fifo_out.data;
  assign feed_tuser_o = fifo_out.user;
  assign feed_tlast_o = fifo_out.last;

  gdb_pfbs_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q.sat  <= 2'(sum_sat_i[0]) + 2'(sum_sat_i[1]);
      evt_q.drop <= enable_i && sum_valid_i[0] && (stop_q || !fifo_ready);
    end
  end

  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // Feeder stop
  // ---------------------------------------------------------------------------
  // A disable keeps the sample on the port until it is taken and only then
  // empties the FIFO, so TVALID never falls without a transfer. stop_q holds
  // the owed flush across an enable that returns before the sample is taken.
  always_comb begin
    held       = feed_tvalid_o && !feed_tready_i;
    stop_d     = (stop_q || !enable_i) && held;
    fifo_flush = (stop_q || !enable_i) && !held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= stop_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // History banks
  `GDB_ASSERT(HistNoConflict, (hist_wr & hist_rd) == '0, clk_i, rst_ni)
  `GDB_ASSERT(WriteBankIdle, in_valid_q && busy_q |-> !rd_en_q[wbank_q], clk_i, rst_ni)
  `GDB_ASSERT(WriteBankInRange, wbank_q < PfbSBankW'(NumBanks), clk_i, rst_ni)
  `GDB_ASSERT(FillInRange, fill_q <= PfbSFillW'(PfbSTaps), clk_i, rst_ni)
  `GDB_ASSERT(ReadSetSize, busy_q |-> $countones(rd_en_q) <= int'(PfbSTaps), clk_i, rst_ni)

  // Input order
  `GDB_ASSERT(InputIndexOrder, in_valid_q |-> in_q.index == expect_q, clk_i, rst_ni)
  `GDB_ASSERT(InputConsecutive, in_valid_q && (in_q.index != LastIndex) && enable_i |=> in_valid_q,
              clk_i, rst_ni)
  `GDB_ASSERT(StepNotOverrun, done |-> !busy_q || last, clk_i, rst_ni)

  // Coefficients
  `GDB_ASSERT(CoefNotDuringStep, coef_in_en || coef_in_en_q || coef_wr_q != '0 |-> !busy_q, clk_i,
              rst_ni)
  `GDB_ASSERT(CoefInRange, coef_in_en |-> tbl_i.addr < TblAddrW'(FeedCoefs), clk_i, rst_ni)
  `GDB_ASSERT(CoefOneRam, $onehot0(coef_wr_q), clk_i, rst_ni)
  `GDB_ASSERT(CoefBankInRange, coef_in_en_q |-> coef_in_bank_q < PfbSBankW'(PfbSTaps), clk_i,
              rst_ni)

  // Feeder FIFO and stream
  `GDB_ASSERT(FifoCountInRange, fifo_count <= FifoCntW'(FeedFifoDepth), clk_i, rst_ni)
  `GDB_ASSERT(DropOnlyWhenFull, evt_q.drop |-> $past(stop_q) || $past(fifo_count)
                                == FifoCntW'(FeedFifoDepth), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(FeedValidKnown, feed_tvalid_o, clk_i, rst_ni)
  logic [FeedWordW-1:0] feed_word;
  assign feed_word = {feed_tlast_o, feed_tuser_o, feed_tdata_o};
  `GDB_ASSERT_STABLE_UNTIL_READY(FeedHeldUntilReady, feed_tvalid_o, feed_tready_i, feed_word,
                                 clk_i, rst_ni)
  `GDB_ASSERT(FeedStopsAfterTaken, (stop_q || !enable_i) && !held |=> !feed_tvalid_o, clk_i, rst_ni)

  // Flush on disable
  logic idle, quiet;

  assign idle = !busy_q && count_q == '0 && fill_q == '0 && expect_q == '0 && !in_valid_q &&
      !read_valid_q && !tap_valid_i && sum_valid_i == '0 && sum_sat_i == '0;
  assign quiet = !read_valid_q && !tap_valid_i && sum_valid_i == '0 && sum_sat_i == '0 && !push;

  `GDB_ASSERT_FLUSH(flush, done, idle, quiet, clk_i, rst_ni)

endmodule
