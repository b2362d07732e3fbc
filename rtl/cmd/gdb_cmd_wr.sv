// -----------------------------------------------------------------------------
// gdb_cmd_wr.sv : AXI4 write arbiter for status words and result blocks
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_wr
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ring status words, one beat each, several in flight
    input  logic                ring_valid_i,
    output logic                ring_take_o,
    input  logic [AxiAddrW-1:0] ring_addr_i,
    input  logic [AxiDataW-1:0] ring_data_i,
    input  logic [AxiStrbW-1:0] ring_strb_i,
    output logic                ring_resp_o,
    output logic                ring_err_o,

    // Stats block, request held until its response
    input  logic                                     stats_req_i,
    input  logic [       AxiAddrW-1:0]               stats_addr_i,
    input  logic [StatsBlockBeats-1:0][AxiDataW-1:0] stats_block_i,
    output logic                                     stats_resp_o,
    output logic                                     stats_err_o,

    // Mon block, request held until its response
    input  logic                          mon_req_i,
    input  logic           [AxiAddrW-1:0] mon_addr_i,
    input  gdb_mon_block_t                mon_block_i,
    output logic                          mon_resp_o,
    output logic                          mon_err_o,

    // AXI4 write channels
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
    // SLVERR and DECERR both set bit 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_bresp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned IndexW = $clog2(StatsBlockBeats);

  // ---------------------------------------------------------------------------
  // Grant: one burst at a time on AW and W, blocks ahead of status words
  // ---------------------------------------------------------------------------
  logic aw_valid_q, w_valid_q, w_last_q;
  logic stats_flight_q, mon_flight_q;
  logic               [  AxiIdW-1:0] aw_id_q;
  logic               [AxiAddrW-1:0] aw_addr_q;
  logic               [         7:0] aw_len_q;
  logic               [AxiDataW-1:0] w_data_q;
  logic               [AxiStrbW-1:0] w_strb_q;
  logic               [  IndexW-1:0] beat_q;
  gdb_cmd_wr_source_e                source_q;

  logic idle, grant, take_stats, take_mon, take_ring;
  gdb_cmd_wr_source_e                grant_source;
  logic               [  IndexW-1:0] last_beat;
  logic               [  IndexW-1:0] beat_next;
  logic               [AxiDataW-1:0] beat_data;
  logic                              w_fire;

  assign idle       = !aw_valid_q && !w_valid_q;
  assign take_mon   = idle && mon_req_i && !mon_flight_q;
  assign take_stats = idle && !take_mon && stats_req_i && !stats_flight_q;
  assign take_ring  = idle && !take_mon && !take_stats && ring_valid_i;
  assign grant      = take_mon || take_stats || take_ring;

  always_comb begin
    grant_source = SrcRing;
    if (take_mon) grant_source = SrcMon;
    else if (take_stats) grant_source = SrcStats;
  end

  assign ring_take_o = take_ring;

  // ---------------------------------------------------------------------------
  // Beat data
  // ---------------------------------------------------------------------------
  logic [MonBlockBeats-1:0][AxiDataW-1:0] mon_beats;
  gdb_cmd_wr_source_e beat_source;
  assign mon_beats   = mon_block_i;
  assign w_fire      = w_valid_q && m_axi_wready_i;
  assign beat_next   = grant ? '0 : beat_q + IndexW'(1);
  assign beat_source = grant ? grant_source : source_q;

  always_comb begin
    case (beat_source)
      SrcStats: begin
        beat_data = stats_block_i[beat_next];
        last_beat = IndexW'(StatsBlockBeats - 1);
      end
      SrcMon: begin
        beat_data = mon_beats[beat_next[$clog2(MonBlockBeats)-1:0]];
        last_beat = IndexW'(MonBlockBeats - 1);
      end
      default: begin
        beat_data = ring_data_i;
        last_beat = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Address and data registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      w_last_q   <= 1'b0;
      beat_q     <= '0;
      source_q   <= SrcRing;
    end else begin
      if (grant) begin
        aw_valid_q <= 1'b1;
        aw_len_q   <= 8'(last_beat);
        source_q   <= grant_source;
        case (grant_source)
          SrcStats: begin
            aw_id_q   <= AwIdStats;
            aw_addr_q <= stats_addr_i;
          end
          SrcMon: begin
            aw_id_q   <= AwIdMon;
            aw_addr_q <= mon_addr_i;
          end
          default: begin
            aw_id_q   <= AwIdRing;
            aw_addr_q <= ring_addr_i;
          end
        endcase
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end

      if (grant || (w_fire && !w_last_q)) begin
        w_valid_q <= 1'b1;
        w_data_q  <= beat_data;
        w_strb_q  <= (beat_source == SrcRing) ? ring_strb_i : '1;
        w_last_q  <= (beat_next == last_beat);
        beat_q    <= beat_next;
      end else if (w_fire) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = aw_id_q;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = aw_len_q;
  assign m_axi_awsize_o  = Size16;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_wvalid_o  = w_valid_q;
  assign m_axi_wdata_o   = w_data_q;
  assign m_axi_wstrb_o   = w_strb_q;
  assign m_axi_wlast_o   = w_last_q;

  // ---------------------------------------------------------------------------
  // Responses, registered and routed by BID
  // ---------------------------------------------------------------------------
  logic bready_q, b_valid_q, b_error_q;
  logic [AxiIdW-1:0] b_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q       <= 1'b0;
      b_valid_q      <= 1'b0;
      b_id_q         <= '0;
      b_error_q      <= 1'b0;
      stats_flight_q <= 1'b0;
      mon_flight_q   <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      b_id_q    <= m_axi_bid_i;
      b_error_q <= m_axi_bresp_i[1];
      if (take_stats) begin
        stats_flight_q <= 1'b1;
      end else if (stats_resp_o) begin
        stats_flight_q <= 1'b0;
      end
      if (take_mon) begin
        mon_flight_q <= 1'b1;
      end else if (mon_resp_o) begin
        mon_flight_q <= 1'b0;
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign ring_resp_o    = b_valid_q && (b_id_q == AwIdRing);
  assign stats_resp_o   = b_valid_q && (b_id_q == AwIdStats);
  assign mon_resp_o     = b_valid_q && (b_id_q == AwIdMon);
  assign ring_err_o     = b_error_q;
  assign stats_err_o    = b_error_q;
  assign mon_err_o      = b_error_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_STABLE_UNTIL_READY(AwHeld, m_axi_awvalid_o, m_axi_awready_i, {
                                 m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(WHeld, m_axi_wvalid_o, m_axi_wready_i, {
                                 m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}, clk_i, rst_ni)
  `GDB_ASSERT(OneGrant, $onehot0({take_ring, take_stats, take_mon}), clk_i, rst_ni)
  `GDB_ASSERT(KnownBid, m_axi_bvalid_i |-> m_axi_bid_i inside {AwIdRing, AwIdStats, AwIdMon},
              clk_i, rst_ni)
  `GDB_ASSERT(StatsRespInFlight, stats_resp_o |-> stats_flight_q, clk_i, rst_ni)
  `GDB_ASSERT(MonRespInFlight, mon_resp_o |-> mon_flight_q, clk_i, rst_ni)
  `GDB_ASSERT(StatsHeld, stats_flight_q |-> stats_req_i && $stable(stats_addr_i), clk_i, rst_ni)
  `GDB_ASSERT(MonHeld, mon_flight_q && !mon_resp_o |-> mon_req_i && $stable(mon_block_i), clk_i,
              rst_ni)
  `GDB_ASSERT(Aligned, m_axi_awvalid_o |-> m_axi_awaddr_o[3:0] == '0, clk_i, rst_ni)
  `GDB_ASSERT(No4kCross,
              m_axi_awvalid_o |-> (m_axi_awaddr_o[11:0] + {m_axi_awlen_o, 4'b0}) < 13'h1000, clk_i,
              rst_ni)

endmodule
