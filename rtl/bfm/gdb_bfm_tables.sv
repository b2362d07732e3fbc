// -----------------------------------------------------------------------------
// gdb_bfm_tables.sv : weight and map banks with the table write port
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_bfm_tables
  import gdb_pkg::*;
  import gdb_bfm_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  gdb_tbl_wr_t                                                tbl_i,
    input  logic                                                       map_re_i,
    input  logic                                                       map_bank_i,
    input  logic           [WordAddrW-1:0]                             map_addr_i,
    output logic           [ NumPipes-1:0][MapCodeW-1:0]               map_rdata_o,
    input  logic           [ NumPipes-1:0]                             wgt_re_i,
    input  logic                                                       wgt_bank_i,
    input  logic           [WordAddrW-1:0]                             wgt_addr_i,
    output logic           [ NumPipes-1:0][ NumElem-1:0][WgtCodeW-1:0] wgt_rdata_o,
    input  gdb_scrub_req_t                                             scrub_req_i,
    output gdb_scrub_rsp_t                                             scrub_rsp_o
);

  localparam int unsigned NumBanks = 2;

  // ---------------------------------------------------------------------------
  // Table write register
  // ---------------------------------------------------------------------------
  logic tw_valid_q;
  // The valid bit is taken by tw_valid_q
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_tbl_wr_t tw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tw_scrub_q;
  logic tw_map, tw_wgt, tw_sweep;
  logic tw_pipe;
  logic [WordAddrW-1:0] tw_addr;
  logic tw_drop;
  logic [NumBanks-1:0] bfm_busy;
  logic port_write;

  assign port_write = tbl_i.valid && (tbl_i.sweep || tbl_i.target == TblWgt ||
                                      tbl_i.target == TblMap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q <= 1'b0;
      tw_scrub_q <= 1'b0;
      tw_q       <= '0;
    end else begin
      tw_valid_q <= port_write;
      tw_scrub_q <= tbl_i.valid && scrub_req_i.wb;
      tw_q <= tbl_i;
    end
  end

  // A scrubber write-back that meets a beamformer read of its bank is dropped
  assign tw_drop  = tw_valid_q && tw_scrub_q && bfm_busy[tw_q.bank];

  // A sweep names the word address directly, a table write names the slot
  assign tw_sweep = tw_valid_q && tw_q.sweep;
  assign tw_map   = tw_valid_q && !tw_drop && !tw_q.sweep && (tw_q.target == TblMap);
  assign tw_wgt   = tw_valid_q && !tw_drop && !tw_q.sweep && (tw_q.target == TblWgt);
  assign tw_pipe  = tw_q.addr[0];
  assign tw_addr  = tw_q.sweep ? WordAddrW'(tw_q.addr) : WordAddrW'(tw_q.addr[SlotW-1:1]);

  // ---------------------------------------------------------------------------
  // Write data copies
  // ---------------------------------------------------------------------------
  // Each bank keeps a copy for its map RAMs, and each bank and pipe one for its
  // weight RAMs, because synthesis buffers no net that leaves this module and
  // a single register would drive the data pins of every RAM.
  logic [NumBanks-1:0][MapCodeW-1:0]               map_wdata_q;
  logic [NumBanks-1:0][NumPipes-1:0][WgtCodeW-1:0] wgt_wdata_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_wdata
    logic map_take;

    assign map_take = tbl_i.valid && (tbl_i.sweep ||
                                      (tbl_i.target == TblMap && tbl_i.bank == 1'(unsigned'(b))));

    always_ff @(posedge clk_i) begin
      if (map_take) begin
        map_wdata_q[b] <= tbl_i.sweep ? '0 : tbl_i.data[MapCodeW-1:0];
      end
    end

    for (genvar q = 0; q < NumPipes; q++) begin : g_pipe
      logic wgt_take;

      assign wgt_take = tbl_i.valid && (tbl_i.sweep ||
                                        (tbl_i.target == TblWgt && tbl_i.bank == 1'(unsigned'(b)) &&
                                         tbl_i.addr[0] == 1'(unsigned'(q))));

      always_ff @(posedge clk_i) begin
        if (wgt_take) begin
          wgt_wdata_q[b][q] <= tbl_i.sweep ? '0 : tbl_i.data[WgtCodeW-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read bank registers
  // ---------------------------------------------------------------------------
  logic map_bank_q;
  logic wgt_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_bank_q <= 1'b0;
      wgt_bank_q <= 1'b0;
    end else begin
      if (map_re_i) map_bank_q <= map_bank_i;
      if (|wgt_re_i) wgt_bank_q <= wgt_bank_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Scrubber row reads
  // ---------------------------------------------------------------------------
  gdb_bfm_scrub_entry_t scrub_in, scrub_head;
  logic scrub_head_valid, scrub_queue_ready, scrub_free, scrub_read;
  logic [NumBanks-1:0] bank_free;
  logic [ScrubGapW-1:0] scrub_gap_q;
  logic scrub_read_q;
  logic scrub_read_epoch_q, scrub_read_bank_q;
  logic [BeatW-1:0] scrub_read_addr_q;
  // Credits of the scrubber bound the queue, so its count is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ScrubQueueDepth+1)-1:0] scrub_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wb_done_q, wb_dropped_q;

  assign scrub_in = '{
          epoch: scrub_req_i.epoch,
          bank: scrub_req_i.bank,
          addr: scrub_req_i.addr,
          gap: scrub_req_i.gap
      };

  // The scrubber holds a credit for every entry, so the queue never refuses
  gdb_fifo #(
      .Depth(ScrubQueueDepth),
      .Width($bits(gdb_bfm_scrub_entry_t))
  ) u_scrub_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (scrub_req_i.valid),
      .in_ready_o (scrub_queue_ready),
      .in_data_i  (scrub_in),
      .out_valid_o(scrub_head_valid),
      .out_ready_i(scrub_read),
      .out_data_o (scrub_head),
      .count_o    (scrub_queue_count)
  );

  // Bank use in this cycle. A write on the table port also holds off a row
  // read, because it would land after the read and the scrubber tracks the
  // command's writes only from the cycle of the read on.
  logic [NumBanks-1:0] port_busy;

  for (genvar b = 0; b < NumBanks; b++) begin : g_busy
    assign bfm_busy[b] = (map_re_i && map_bank_i == 1'(unsigned'(b))) ||
                         ((|wgt_re_i) && wgt_bank_i == 1'(unsigned'(b)));
    assign port_busy[b] = port_write && (tbl_i.sweep || tbl_i.bank == 1'(unsigned'(b)));
    assign bank_free[b] = !bfm_busy[b] && !port_busy[b] &&
                          !(tw_valid_q && (tw_q.sweep || tw_q.bank == 1'(unsigned'(b))));
  end

  // GAP free cycles pass unused after each row read
  assign scrub_free = scrub_head_valid && bank_free[scrub_head.bank];
  assign scrub_read = scrub_free && (scrub_gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_gap_q        <= '0;
      scrub_read_q       <= 1'b0;
      scrub_read_epoch_q <= 1'b0;
      scrub_read_bank_q  <= 1'b0;
      scrub_read_addr_q  <= '0;
      wb_done_q          <= 1'b0;
      wb_dropped_q       <= 1'b0;
    end else begin
      if (scrub_read) begin
        scrub_gap_q        <= scrub_head.gap;
        scrub_read_epoch_q <= scrub_head.epoch;
        scrub_read_bank_q  <= scrub_head.bank;
        scrub_read_addr_q  <= scrub_head.addr;
      end else if (scrub_free) begin
        scrub_gap_q <= scrub_gap_q - 1'b1;
      end
      scrub_read_q <= scrub_read;
      wb_done_q    <= tw_valid_q && tw_scrub_q && !tw_drop;
      wb_dropped_q <= tw_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  logic [MapCodeW-1:0] map_rdata[NumBanks][NumPipes];
  logic [WgtCodeW-1:0] wgt_rdata[NumBanks][NumPipes] [NumElem];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar q = 0; q < NumPipes; q++) begin : g_pipe

      // Map word of slot 2 * addr + q
      logic map_we;
      logic map_re;
      logic map_scrub;

      assign map_we = tw_sweep ||
                      (tw_map && tw_q.bank == 1'(unsigned'(b)) && tw_pipe == 1'(unsigned'(q)));
      assign map_re = map_re_i && (map_bank_i == 1'(unsigned'(b)));
      assign map_scrub = scrub_read && (scrub_head.bank == 1'(unsigned'(b)));

      gdb_ram_sp #(
          .Depth(NumBeats),
          .Width(MapCodeW)
      ) u_map (
          .clk_i  (clk_i),
          .req_i  (map_we || map_re || map_scrub),
          .we_i   (map_we),
          .addr_i (map_we ? tw_addr : map_re ? map_addr_i : WordAddrW'(scrub_head.addr)),
          .wdata_i(map_wdata_q[b]),
          .rdata_o(map_rdata[b][q])
      );

      `GDB_ASSERT(MapWriteNotRead, !(map_we && map_re), clk_i, rst_ni)
      `GDB_ASSERT(MapDataCopied,
                  map_we |-> map_wdata_q[b] == (tw_sweep ? '0 : tw_q.data[MapCodeW-1:0]), clk_i,
                  rst_ni)
      `GDB_ASSERT(MapScrubAlone, map_scrub |-> !map_we && !map_re, clk_i, rst_ni)

      // One weight RAM per element
      for (genvar e = 0; e < NumElem; e++) begin : g_elem
        logic wgt_we;
        logic wgt_re;
        logic wgt_scrub;

        assign wgt_we = tw_sweep ||
                        (tw_wgt && tw_q.bank == 1'(unsigned'(b)) && tw_pipe == 1'(unsigned'(q)) &&
                         tw_q.sel == TblSelW'(unsigned'(e)));
        assign wgt_re = wgt_re_i[q] && (wgt_bank_i == 1'(unsigned'(b)));
        assign wgt_scrub = scrub_read && (scrub_head.bank == 1'(unsigned'(b)));

        gdb_ram_sp #(
            .Depth(NumBeats),
            .Width(WgtCodeW)
        ) u_wgt (
            .clk_i  (clk_i),
            .req_i  (wgt_we || wgt_re || wgt_scrub),
            .we_i   (wgt_we),
            .addr_i (wgt_we ? tw_addr : wgt_re ? wgt_addr_i : WordAddrW'(scrub_head.addr)),
            .wdata_i(wgt_wdata_q[b][q]),
            .rdata_o(wgt_rdata[b][q][e])
        );

        `GDB_ASSERT(WgtWriteNotRead, !(wgt_we && wgt_re), clk_i, rst_ni)
        `GDB_ASSERT(WgtDataCopied,
                    wgt_we |-> wgt_wdata_q[b][q] == (tw_sweep ? '0 : tw_q.data[WgtCodeW-1:0]),
                    clk_i, rst_ni)
        `GDB_ASSERT(WgtScrubAlone, wgt_scrub |-> !wgt_we && !wgt_re, clk_i, rst_ni)
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data of the bank read
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NumPipes; q++) begin
      map_rdata_o[q] = map_rdata[map_bank_q][q];
      for (int unsigned e = 0; e < NumElem; e++) begin
        wgt_rdata_o[q][e] = wgt_rdata[wgt_bank_q][q][e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scrubber row data and write-back outcome
  // ---------------------------------------------------------------------------
  always_comb begin
    scrub_rsp_o            = '0;
    scrub_rsp_o.valid      = scrub_read_q;
    scrub_rsp_o.epoch      = scrub_read_epoch_q;
    scrub_rsp_o.bank       = scrub_read_bank_q;
    scrub_rsp_o.addr       = scrub_read_addr_q;
    scrub_rsp_o.wb_done    = wb_done_q;
    scrub_rsp_o.wb_dropped = wb_dropped_q;
    for (int unsigned q = 0; q < NumPipes; q++) begin
      scrub_rsp_o.map[q] = map_rdata[scrub_read_bank_q][q];
      for (int unsigned e = 0; e < NumElem; e++) begin
        scrub_rsp_o.wgt[q][e] = wgt_rdata[scrub_read_bank_q][q][e];
      end
    end
  end

  `GDB_ASSERT(ScrubQueueRoom, scrub_req_i.valid |-> scrub_queue_ready, clk_i, rst_ni)
  `GDB_ASSERT(ScrubRowInRange, scrub_req_i.valid |-> scrub_req_i.addr < BeatW'(NumBeats), clk_i,
              rst_ni)
  // verilog_format: off
  `GDB_ASSERT(ScrubWriteBackKind,
              tbl_i.valid && scrub_req_i.wb |->
                  !tbl_i.sweep && (tbl_i.target == TblWgt || tbl_i.target == TblMap),
              clk_i, rst_ni)
  // verilog_format: on
  `GDB_ASSERT(SlotInRange, tw_map || tw_wgt |-> tw_q.addr < TblAddrW'(NumSlots), clk_i, rst_ni)
  `GDB_ASSERT(SweepInRange, tw_sweep |-> tw_q.addr < TblAddrW'(NumBeats), clk_i, rst_ni)
  `GDB_ASSERT(ElemInRange, tw_wgt |-> tw_q.sel < TblSelW'(NumElem), clk_i, rst_ni)

endmodule
