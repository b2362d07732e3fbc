// -----------------------------------------------------------------------------
// gdb_sw_tbl.sv : feeder bin ownership table, two banks
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_sw_tbl
  import gdb_pkg::*;
  import gdb_sw_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Only the bin table fields of a table write are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_tbl_wr_t               tbl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      rd_en_i,
    input  logic                      rd_bank_i,
    input  logic        [SwAddrW-1:0] rd_addr_i,
    output gdb_sw_bin_t [        1:0] rd_entry_o
);

  localparam int unsigned NumBanks = 2;

  // Entry [bank][bin bit 10][bin bits 9:0]
  gdb_sw_bin_t [NumBanks-1:0][1:0][SwHalfBins-1:0] entry_q;
  gdb_sw_bin_t [         1:0]                      rd_entry_q;

  // The table write arrives straight from the command unit's output mux and
  // its bin decode fans out to every entry of both banks, so it is registered
  // here first. The write lands one cycle later; a bank is written only while
  // it is the standby bank or by the reset sweep, and a commit seals the
  // standby bank many cycles before a swap can make it the one read.
  logic                                            wr_en;
  logic                                            wr_en_q;
  logic                                            wr_bank_q;
  logic        [    BinW-1:0]                      wr_bin_q;
  gdb_sw_bin_t                                     wr_data_q;

  assign wr_en = tbl_i.valid && (tbl_i.target == TblBin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_bank_q <= 1'b0;
      wr_bin_q  <= '0;
    end else begin
      wr_en_q <= wr_en;
      if (wr_en) begin
        wr_bank_q <= tbl_i.bank;
        wr_bin_q  <= tbl_i.addr[BinW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      wr_data_q <= gdb_sw_bin_t'(tbl_i.data[1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Table flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (wr_en_q) begin
      entry_q[wr_bank_q][wr_bin_q[BinW-1]][wr_bin_q[SwAddrW-1:0]] <= wr_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port, both bins of a pair
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_entry_q <= '0;
    end else if (rd_en_i) begin
      for (int unsigned h = 0; h < 2; h++) begin
        rd_entry_q[h] <= entry_q[rd_bank_i][h][rd_addr_i];
      end
    end
  end

  assign rd_entry_o = rd_entry_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(BinInRange, wr_en |-> tbl_i.addr < TblAddrW'(FeedK), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(RdEntryKnown, rd_entry_q, clk_i, rst_ni)

endmodule
