// -----------------------------------------------------------------------------
// gdb_covar_acc.sv : accumulator RAM, read-modify-write and entry readout
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_covar_acc
  import gdb_pkg::*;
  import gdb_covar_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  gdb_covar_pair_t                   pair_i,
    input  gdb_covar_prod_t                   prod_i,
    input  logic                              read_start_i,
    input  logic            [CovEntriesW-1:0] entries_i,
    input  logic                              empty_i,
    output logic                              entry_valid_o,
    output gdb_cov_entry_t                    entry_o,
    input  logic                              entry_ready_i,
    output logic                              busy_o
);

  localparam int unsigned HighW = CovAccW - CovLowW;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef logic [CovPairW-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Accumulator RAM, {im, re} per entry
  // ---------------------------------------------------------------------------
  logic ram_we, ram_re;
  index_t ram_waddr, ram_raddr;
  gdb_cov_entry_t ram_wdata, ram_rdata;

  gdb_ram_1r1w #(
      .Depth(CovMaxPairs),
      .Width(CovWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Product stage, read issued
  // ---------------------------------------------------------------------------
  logic prod_valid_q;
  gdb_covar_pair_t prod_pair_q;
  gdb_covar_prod_t prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prod_pair_q <= pair_i;
      prod_q      <= prod_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Low half of the sums
  // ---------------------------------------------------------------------------
  // The first integrated step of a window writes its products, so nothing
  // left by an earlier window is added
  logic signed [CovAccW-1:0] old_re, old_im, add_re, add_im;
  logic [CovLowW:0] low_re, low_im;
  logic   low_valid_q;
  index_t low_index_q;
  logic   low_diagonal_q;
  logic [CovLowW-1:0] low_re_q, low_im_q;
  logic carry_re_q, carry_im_q;
  logic [HighW-1:0] old_re_q, old_im_q, add_re_q, add_im_q;

  assign old_re = prod_pair_q.first ? '0 : ram_rdata.re;
  assign old_im = prod_pair_q.first ? '0 : ram_rdata.im;
  assign add_re = CovAccW'(prod_q.re);
  assign add_im = CovAccW'(prod_q.im);
  assign low_re = (CovLowW + 1)'(old_re[CovLowW-1:0]) + (CovLowW + 1)'(add_re[CovLowW-1:0]);
  assign low_im = (CovLowW + 1)'(old_im[CovLowW-1:0]) + (CovLowW + 1)'(add_im[CovLowW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      low_index_q    <= prod_pair_q.index;
      low_diagonal_q <= prod_pair_q.diagonal;
      low_re_q       <= low_re[CovLowW-1:0];
      low_im_q       <= low_im[CovLowW-1:0];
      carry_re_q     <= low_re[CovLowW];
      carry_im_q     <= low_im[CovLowW];
      old_re_q       <= old_re[CovAccW-1:CovLowW];
      old_im_q       <= old_im[CovAccW-1:CovLowW];
      add_re_q       <= add_re[CovAccW-1:CovLowW];
      add_im_q       <= add_im[CovAccW-1:CovLowW];
    end
  end

  // ---------------------------------------------------------------------------
  // High half and write
  // ---------------------------------------------------------------------------
  logic write_valid_q;
  index_t write_index_q;
  logic write_diagonal_q;
  gdb_cov_entry_t write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q) begin
      write_index_q    <= low_index_q;
      write_diagonal_q <= low_diagonal_q;
      write_q.re       <= {old_re_q + add_re_q + HighW'(carry_re_q), low_re_q};
      write_q.im       <= {old_im_q + add_im_q + HighW'(carry_im_q), low_im_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Entry readout
  // ---------------------------------------------------------------------------
  // A read is issued only while the FIFO has room for it and for the read
  // still in flight
  logic read_run_q, read_flight_q;
  index_t read_index_q;
  logic read_issue, read_end;
  logic fifo_ready;
  logic [FifoCountW-1:0] fifo_count;
  gdb_cov_entry_t fifo_data;

  assign read_end = read_index_q == index_t'(entries_i - 1'b1);
  assign read_issue = read_run_q &&
      (FifoCountW'(fifo_count) + FifoCountW'(read_flight_q)) < FifoCountW'(FifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_run_q    <= 1'b0;
      read_flight_q <= 1'b0;
      read_index_q  <= '0;
    end else begin
      read_flight_q <= read_issue;
      if (read_start_i) begin
        read_run_q   <= 1'b1;
        read_index_q <= '0;
      end else if (read_issue) begin
        read_run_q   <= !read_end;
        read_index_q <= read_index_q + 1'b1;
      end
    end
  end

  assign fifo_data = empty_i ? '0 : ram_rdata;

  gdb_fifo #(
      .Depth(FifoDepth),
      .Width(CovWordW)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_flight_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_data),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_ready_i),
      .out_data_o (entry_o),
      .count_o    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  assign ram_re    = valid_i || read_issue;
  assign ram_raddr = read_run_q ? read_index_q : pair_i.index;
  assign ram_we    = write_valid_q;
  assign ram_waddr = write_index_q;
  assign ram_wdata = write_q;

  assign busy_o    = prod_valid_q || low_valid_q || write_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Every word between its read and its write is in one of three stages
  logic read_hazard;

  assign read_hazard = (prod_valid_q && prod_pair_q.index == ram_raddr) ||
      (low_valid_q && low_index_q == ram_raddr) || (write_valid_q && write_index_q == ram_raddr);

  `GDB_ASSERT(ReadAfterWrite, ram_re |-> !read_hazard, clk_i, rst_ni)
  `GDB_ASSERT(ReadoutWhileIdle, read_run_q || read_flight_q |-> !valid_i && !busy_o, clk_i, rst_ni)
  `GDB_ASSERT(ReadoutStartWhileIdle, read_start_i |-> !read_run_q && !read_flight_q && !busy_o,
              clk_i, rst_ni)
  `GDB_ASSERT(FifoRoom, read_flight_q |-> fifo_ready, clk_i, rst_ni)
  `GDB_ASSERT(EntriesInRange,
              read_run_q |-> entries_i != '0 && entries_i <= CovEntriesW'(CovMaxPairs), clk_i,
              rst_ni)
  `GDB_ASSERT(DiagonalImZero, write_valid_q && write_diagonal_q |-> write_q.im == '0, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(EntryValidKnown, entry_valid_o, clk_i, rst_ni)
  `GDB_ASSERT(EntryKnown, entry_valid_o |-> !$isunknown(entry_o), clk_i, rst_ni)

endmodule
