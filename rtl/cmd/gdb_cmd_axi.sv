// -----------------------------------------------------------------------------
// gdb_cmd_axi.sv : AXI4 memory port of the command unit
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_axi
  import gdb_pkg::*;
#(
    parameter int unsigned MaxReads = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring reads and status words
    input  logic                ring_ar_valid_i,
    output logic                ring_ar_ready_o,
    input  logic [AxiAddrW-1:0] ring_ar_addr_i,
    input  logic [         7:0] ring_ar_len_i,
    output logic                ring_r_valid_o,
    input  logic                ring_st_valid_i,
    output logic                ring_st_take_o,
    input  logic [AxiAddrW-1:0] ring_st_addr_i,
    input  logic [AxiDataW-1:0] ring_st_data_i,
    input  logic [AxiStrbW-1:0] ring_st_strb_i,
    output logic                ring_st_resp_o,
    output logic                ring_st_err_o,

    // Table fetch reads
    input  logic                fetch_ar_valid_i,
    output logic                fetch_ar_ready_o,
    input  logic [AxiAddrW-1:0] fetch_ar_addr_i,
    input  logic [         7:0] fetch_ar_len_i,
    output logic                fetch_r_valid_o,
    input  logic                fetch_r_ready_i,

    // Stats block
    input  logic                             stats_snap_i,
    input  logic                             stats_req_i,
    input  logic [   AxiAddrW-1:0]           stats_addr_i,
    input  logic [NumCounters-1:0][CntW-1:0] stats_snapshot_i,
    output logic                             stats_resp_o,
    output logic                             stats_err_o,

    // Mon block
    input  logic                          mon_req_i,
    input  logic           [AxiAddrW-1:0] mon_addr_i,
    input  gdb_mon_block_t                mon_block_i,
    output logic                          mon_resp_o,
    output logic                          mon_err_o,

    // Cov block
    input  gdb_cov_wr_t    cov_wr_i,
    input  logic           cov_entry_valid_i,
    input  gdb_cov_entry_t cov_entry_i,
    output logic           cov_entry_ready_o,
    output logic           cov_done_o,
    output logic           cov_err_o,

    // AXI4 manager
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic                m_axi_rlast_i
);

  localparam logic [AxiIdW-1:0] RingId = AxiIdW'(0);
  localparam logic [AxiIdW-1:0] TableId = AxiIdW'(1);
  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned ReadW = $clog2(MaxReads + 1);

  // ---------------------------------------------------------------------------
  // Read address register, ring ahead of tables, four bursts in flight
  // ---------------------------------------------------------------------------
  logic                ar_valid_q;
  logic [  AxiIdW-1:0] ar_id_q;
  logic [AxiAddrW-1:0] ar_addr_q;
  logic [         7:0] ar_len_q;
  logic [   ReadW-1:0] reads_q;
  logic ar_load, ar_ring, ar_fetch, ar_valid_d, r_last_fire;

  assign ar_load = (!ar_valid_q || m_axi_arready_i) && reads_q < ReadW'(MaxReads);
  assign ar_ring = ar_load && ring_ar_valid_i;
  assign ar_fetch = ar_load && !ring_ar_valid_i && fetch_ar_valid_i;
  assign ar_valid_d = ar_ring || ar_fetch || (ar_valid_q && !m_axi_arready_i);
  assign r_last_fire = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      reads_q    <= '0;
    end else begin
      ar_valid_q <= ar_valid_d;
      if (ar_ring) begin
        ar_id_q   <= RingId;
        ar_addr_q <= ring_ar_addr_i;
        ar_len_q  <= ring_ar_len_i;
      end else if (ar_fetch) begin
        ar_id_q   <= TableId;
        ar_addr_q <= fetch_ar_addr_i;
        ar_len_q  <= fetch_ar_len_i;
      end
      reads_q <= reads_q + ReadW'(ar_ring || ar_fetch) - ReadW'(r_last_fire);
    end
  end

  assign ring_ar_ready_o  = ar_ring;
  assign fetch_ar_ready_o = ar_fetch;
  assign m_axi_arvalid_o  = ar_valid_q;
  assign m_axi_arid_o     = ar_id_q;
  assign m_axi_araddr_o   = ar_addr_q;
  assign m_axi_arlen_o    = ar_len_q;
  assign m_axi_arsize_o   = Size16;
  assign m_axi_arburst_o  = BurstIncr;

  // ---------------------------------------------------------------------------
  // Read data by ID
  // ---------------------------------------------------------------------------
  assign ring_r_valid_o   = m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i == RingId;
  assign fetch_r_valid_o  = m_axi_rvalid_i && m_axi_rid_i == TableId;

  // The ring has a place for every beat it asks for, so the table fetch alone sets RREADY
  assign m_axi_rready_o   = fetch_r_ready_i;

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  logic [StatsBlockBeats*4-1:0][CntW-1:0] stats_words;

  assign stats_words = $bits(stats_words)'(stats_snapshot_i);

  // The counters take the snapshot a cycle after the request, so the block
  // write waits for it
  logic stats_snap_q, stats_block_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_snap_q <= 1'b0;
    end else begin
      stats_snap_q <= stats_snap_i;
    end
  end

  assign stats_block_req = stats_req_i && !stats_snap_q;

  gdb_cmd_wr u_wr (
      .clk_i,
      .rst_ni,
      .ring_valid_i (ring_st_valid_i),
      .ring_take_o  (ring_st_take_o),
      .ring_addr_i  (ring_st_addr_i),
      .ring_data_i  (ring_st_data_i),
      .ring_strb_i  (ring_st_strb_i),
      .ring_resp_o  (ring_st_resp_o),
      .ring_err_o   (ring_st_err_o),
      .stats_req_i  (stats_block_req),
      .stats_addr_i,
      .stats_block_i(stats_words),
      .stats_resp_o,
      .stats_err_o,
      .mon_req_i,
      .mon_addr_i,
      .mon_block_i,
      .mon_resp_o,
      .mon_err_o,
      .cov_wr_i,
      .cov_entry_valid_i,
      .cov_entry_i,
      .cov_entry_ready_o,
      .cov_done_o,
      .cov_err_o,
      .m_axi_awvalid_o,
      .m_axi_awready_i,
      .m_axi_awid_o,
      .m_axi_awaddr_o,
      .m_axi_awlen_o,
      .m_axi_awsize_o,
      .m_axi_awburst_o,
      .m_axi_wvalid_o,
      .m_axi_wready_i,
      .m_axi_wdata_o,
      .m_axi_wstrb_o,
      .m_axi_wlast_o,
      .m_axi_bvalid_i,
      .m_axi_bready_o,
      .m_axi_bid_i,
      .m_axi_bresp_i
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [ReadW-1:0] port_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_reads_q <= '0;
    end else begin
      port_reads_q <= port_reads_q + ReadW'(m_axi_arvalid_o && m_axi_arready_i)
                                   - ReadW'(r_last_fire);
    end
  end

  `GDB_ASSERT_STABLE_UNTIL_READY(ArStable, m_axi_arvalid_o, m_axi_arready_i, {
                                 m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                                 m_axi_arburst_o}, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(AwStable, m_axi_awvalid_o, m_axi_awready_i, {
                                 m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                                 m_axi_awburst_o}, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(WStable, m_axi_wvalid_o, m_axi_wready_i, {
                                 m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}, clk_i, rst_ni)
  `GDB_ASSERT(ReadsBounded, port_reads_q <= ReadW'(MaxReads), clk_i, rst_ni)
  `GDB_ASSERT(KnownRid, m_axi_rvalid_i |-> m_axi_rid_i inside {RingId, TableId}, clk_i, rst_ni)

  // AXI outputs driven by flops
  `GDB_ASSERT(ArvalidRegistered, $past(rst_ni) |-> m_axi_arvalid_o == $past(ar_valid_d), clk_i,
              rst_ni)
  `GDB_ASSERT(ArvalidFlop, m_axi_arvalid_o == ar_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(AraddrFlop, m_axi_araddr_o == ar_addr_q, clk_i, rst_ni)
  `GDB_ASSERT(AwvalidFlop, m_axi_awvalid_o == u_wr.aw_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(AwaddrFlop, m_axi_awaddr_o == u_wr.aw_addr_q, clk_i, rst_ni)
  `GDB_ASSERT(AwidFlop, m_axi_awid_o == u_wr.aw_id_q, clk_i, rst_ni)
  `GDB_ASSERT(AwlenFlop, m_axi_awlen_o == u_wr.aw_len_q, clk_i, rst_ni)
  `GDB_ASSERT(WvalidFlop, m_axi_wvalid_o == u_wr.w_valid_q, clk_i, rst_ni)
  `GDB_ASSERT(WdataFlop, m_axi_wdata_o == u_wr.w_data_q, clk_i, rst_ni)
  `GDB_ASSERT(WlastFlop, m_axi_wlast_o == u_wr.w_last_q, clk_i, rst_ni)
  `GDB_ASSERT(BreadyFlop, m_axi_bready_o == u_wr.bready_q, clk_i, rst_ni)

  // Stats block
  `GDB_ASSERT_INIT(CountersFillStatsBlock, NumCounters * CntW == StatsBlockBeats * AxiDataW)

  // gdb_cmd_cnt loads the snapshot in the cycle after stats_snap_i, which
  // stats_snap_q marks
  logic stats_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_taken_q <= 1'b0;
    end else if (stats_snap_i) begin
      stats_taken_q <= 1'b0;
    end else if (stats_snap_q) begin
      stats_taken_q <= 1'b1;
    end
  end

  `GDB_ASSERT(StatsWriteAfterSnapshot, stats_block_req |-> stats_taken_q, clk_i, rst_ni)

endmodule
