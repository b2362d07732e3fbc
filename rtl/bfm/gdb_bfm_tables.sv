// -----------------------------------------------------------------------------
// gdb_bfm_tables.sv : weight and map banks with the table write port
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_bfm_tables
  import gdb_pkg::*;
  import gdb_bfm_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  gdb_tbl_wr_t                                             tbl_i,
    input  logic                                                    map_re_i,
    input  logic                                                    map_bank_i,
    input  logic        [WordAddrW-1:0]                             map_addr_i,
    output logic        [ NumPipes-1:0][MapCodeW-1:0]               map_rdata_o,
    input  logic        [ NumPipes-1:0]                             wgt_re_i,
    input  logic                                                    wgt_bank_i,
    input  logic        [WordAddrW-1:0]                             wgt_addr_i,
    output logic        [ NumPipes-1:0][ NumElem-1:0][WgtCodeW-1:0] wgt_rdata_o
);

  localparam int unsigned NumBanks = 2;

  // ---------------------------------------------------------------------------
  // Table write register
  // ---------------------------------------------------------------------------
  logic tw_valid_q;
  // The valid bit is taken by the reset flop tw_valid_q
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_tbl_wr_t tw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tw_map, tw_wgt, tw_sweep;
  logic tw_pipe;
  logic [WordAddrW-1:0] tw_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q <= 1'b0;
    end else begin
      tw_valid_q <= tbl_i.valid && (tbl_i.sweep || tbl_i.target == TblWgt ||
                                    tbl_i.target == TblMap);
    end
  end

  always_ff @(posedge clk_i) begin
    tw_q <= tbl_i;
  end

  // A sweep names the word address directly, a table write names the slot
  assign tw_sweep = tw_valid_q && tw_q.sweep;
  assign tw_map   = tw_valid_q && !tw_q.sweep && (tw_q.target == TblMap);
  assign tw_wgt   = tw_valid_q && !tw_q.sweep && (tw_q.target == TblWgt);
  assign tw_pipe  = tw_q.addr[0];
  assign tw_addr  = tw_q.sweep ? WordAddrW'(tw_q.addr) : WordAddrW'(tw_q.addr[SlotW-1:1]);

  // ---------------------------------------------------------------------------
  // Read bank registers
  // ---------------------------------------------------------------------------
  logic map_bank_q;
  logic wgt_bank_q;

  always_ff @(posedge clk_i) begin
    if (map_re_i) map_bank_q <= map_bank_i;
    if (|wgt_re_i) wgt_bank_q <= wgt_bank_i;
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

      assign map_we = tw_sweep || (tw_map && tw_q.bank == 1'(unsigned'(b)) && tw_pipe == 1'(unsigned'(q)));
      assign map_re = map_re_i && (map_bank_i == 1'(unsigned'(b)));

      gdb_ram_sp #(
          .Depth(NumBeats),
          .Width(MapCodeW)
      ) u_map (
          .clk_i  (clk_i),
          .req_i  (map_we || map_re),
          .we_i   (map_we),
          .addr_i (map_we ? tw_addr : map_addr_i),
          .wdata_i(tw_sweep ? '0 : tw_q.data[MapCodeW-1:0]),
          .rdata_o(map_rdata[b][q])
      );

      `GDB_ASSERT(MapWriteNotRead, !(map_we && map_re), clk_i, rst_ni)

      // One weight RAM per element
      for (genvar e = 0; e < NumElem; e++) begin : g_elem
        logic wgt_we;
        logic wgt_re;

        assign wgt_we = tw_sweep || (tw_wgt && tw_q.bank == 1'(unsigned'(b)) && tw_pipe == 1'(unsigned'(q)) &&
                                     tw_q.sel == TblSelW'(unsigned'(e)));
        assign wgt_re = wgt_re_i[q] && (wgt_bank_i == 1'(unsigned'(b)));

        gdb_ram_sp #(
            .Depth(NumBeats),
            .Width(WgtCodeW)
        ) u_wgt (
            .clk_i  (clk_i),
            .req_i  (wgt_we || wgt_re),
            .we_i   (wgt_we),
            .addr_i (wgt_we ? tw_addr : wgt_addr_i),
            .wdata_i(tw_sweep ? '0 : tw_q.data[WgtCodeW-1:0]),
            .rdata_o(wgt_rdata[b][q][e])
        );

        `GDB_ASSERT(WgtWriteNotRead, !(wgt_we && wgt_re), clk_i, rst_ni)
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

  `GDB_ASSERT(SlotInRange, tw_map || tw_wgt |-> tw_q.addr < TblAddrW'(NumSlots), clk_i, rst_ni)
  `GDB_ASSERT(SweepInRange, tw_sweep |-> tw_q.addr < TblAddrW'(NumBeats), clk_i, rst_ni)
  `GDB_ASSERT(ElemInRange, tw_wgt |-> tw_q.sel < TblSelW'(NumElem), clk_i, rst_ni)

endmodule
