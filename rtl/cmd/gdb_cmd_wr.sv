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

    // Cov block, entry bursts from a stream, then the header
    input  gdb_cov_wr_t    cov_wr_i,
    input  logic           cov_entry_valid_i,
    input  gdb_cov_entry_t cov_entry_i,
    output logic           cov_entry_ready_o,
    output logic           cov_done_o,
    output logic           cov_err_o,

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
  localparam int unsigned CovBurstW = $clog2(CovBurstBeats);
  localparam int unsigned CovBurstsW = $clog2(
      (CovMaxPairs + CovBurstBeats - 1) / CovBurstBeats + 1
  );
  localparam int unsigned CovBeatsW = CovPairW + 1;

  // ---------------------------------------------------------------------------
  // cov block progress
  // ---------------------------------------------------------------------------
  logic                            cov_entry_w_q;
  logic                            cov_header_q;
  logic                            cov_err_q;
  logic                            cov_finished_q;
  logic           [CovBurstsW-1:0] cov_bursts_q;
  logic           [CovBurstsW-1:0] cov_resps_q;
  logic           [   CovBurstW:0] cov_take_q;
  logic                            cov_skid_valid_q;
  logic                            cov_skid_last_q;
  gdb_cov_entry_t                  cov_skid_q;

  logic                            cov_open;
  logic           [ CovBeatsW-1:0] cov_sent_beats;
  logic           [ CovBeatsW-1:0] cov_left;
  logic                            cov_entries_left;
  logic                            cov_full_burst;
  logic           [           7:0] cov_entry_len;
  logic           [          11:0] cov_entry_offset;
  logic           [  AxiAddrW-1:0] cov_entry_addr;
  logic                            cov_entry_req;
  logic                            cov_header_req;
  logic                            cov_req;
  logic                            cov_entries_sent;
  logic                            cov_resp;
  logic                            cov_take;
  logic                            cov_take_last;
  logic                            b_error_q;

  assign cov_open = cov_wr_i.valid && !cov_finished_q;
  assign cov_sent_beats = CovBeatsW'({cov_bursts_q, CovBurstW'(0)});
  assign cov_left = cov_wr_i.entries - cov_sent_beats;
  assign cov_entries_left = cov_sent_beats < cov_wr_i.entries;
  assign cov_full_burst = cov_left > CovBeatsW'(CovBurstBeats);
  assign cov_entry_len = cov_full_burst ? 8'(CovBurstBeats - 1) : 8'(cov_left - CovBeatsW'(1));

  // Entry burst b starts 16 + 256 b bytes into the block, inside its page
  assign cov_entry_offset = cov_wr_i.addr[11:0] + 12'({cov_bursts_q, 8'h10});
  assign cov_entry_addr = {cov_wr_i.addr[AxiAddrW-1:12], cov_entry_offset};

  // An entry burst waits for its first beat, the header for every entry response
  assign cov_entries_sent = cov_resps_q == cov_bursts_q;
  assign cov_entry_req = cov_open && cov_entries_left && cov_entry_valid_i;
  assign cov_header_req = cov_open && !cov_entries_left && !cov_header_q && cov_entries_sent;

  // ---------------------------------------------------------------------------
  // Grant: one burst at a time on AW and W, in the fixed priority mon block,
  // stats block, status word, cov burst
  // ---------------------------------------------------------------------------
  // A cov block goes last because it is long and its source waits without
  // harm. Other sources are granted between its bursts, whose beats never
  // mix with theirs.
  logic aw_valid_q, w_valid_q, w_last_q;
  logic stats_flight_q, mon_flight_q;
  logic               [  AxiIdW-1:0] aw_id_q;
  logic               [AxiAddrW-1:0] aw_addr_q;
  logic               [         7:0] aw_len_q;
  logic               [AxiDataW-1:0] w_data_q;
  logic               [AxiStrbW-1:0] w_strb_q;
  logic               [  IndexW-1:0] beat_q;
  gdb_cmd_wr_source_e                source_q;

  logic idle, grant, take_stats, take_mon, take_ring, take_cov, take_cov_entry;
  gdb_cmd_wr_source_e                grant_source;
  logic               [  IndexW-1:0] last_beat;
  logic               [  IndexW-1:0] beat_next;
  logic               [AxiDataW-1:0] beat_data;
  logic                              w_fire;

  assign idle       = !aw_valid_q && !w_valid_q && !cov_entry_w_q;
  assign take_mon   = idle && mon_req_i && !mon_flight_q;
  assign take_stats = idle && !take_mon && stats_req_i && !stats_flight_q;
  assign take_ring  = idle && !take_mon && !take_stats && ring_valid_i;
  assign grant      = take_mon || take_stats || take_ring || take_cov;

  always_comb begin
    grant_source = SrcRing;
    if (take_mon) grant_source = SrcMon;
    else if (take_stats) grant_source = SrcStats;
    else if (take_cov) grant_source = SrcCov;
  end

  assign ring_take_o = take_ring;

  // cov burst, granted last
  always_comb begin
    cov_req        = cov_entry_req || cov_header_req;
    take_cov       = idle && !take_mon && !take_stats && !ring_valid_i && cov_req;
    take_cov_entry = take_cov && cov_entries_left;
  end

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
      SrcCov: begin
        beat_data = cov_wr_i.header;
        last_beat = '0;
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
        aw_len_q   <= take_cov_entry ? cov_entry_len : 8'(last_beat);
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
          SrcCov: begin
            aw_id_q   <= AwIdCov;
            aw_addr_q <= cov_entries_left ? cov_entry_addr : cov_wr_i.addr;
          end
          default: begin
            aw_id_q   <= AwIdRing;
            aw_addr_q <= ring_addr_i;
          end
        endcase
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end

      if (cov_entry_w_q) begin
        if (!w_valid_q || w_fire) begin
          w_valid_q <= cov_skid_valid_q || cov_take;
          w_data_q  <= cov_skid_valid_q ? cov_skid_q : cov_entry_i;
          w_strb_q  <= '1;
          w_last_q  <= cov_skid_valid_q ? cov_skid_last_q : cov_take_last;
        end
      end else if ((grant && !take_cov_entry) || (w_fire && !w_last_q)) begin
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

  // ---------------------------------------------------------------------------
  // cov entry beats
  // ---------------------------------------------------------------------------
  // Beats are taken only while their burst owns W. A skid register keeps the
  // ready a flop, so no path runs from WREADY to gdb_covar.
  assign cov_entry_ready_o = cov_entry_w_q && (cov_take_q != '0) && !cov_skid_valid_q;
  assign cov_take          = cov_entry_ready_o && cov_entry_valid_i;
  assign cov_take_last     = (cov_take_q == (CovBurstW + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_entry_w_q    <= 1'b0;
      cov_take_q       <= '0;
      cov_skid_valid_q <= 1'b0;
      cov_skid_last_q  <= 1'b0;
      cov_skid_q       <= '0;
      cov_bursts_q     <= '0;
      cov_resps_q      <= '0;
      cov_header_q     <= 1'b0;
      cov_err_q        <= 1'b0;
      cov_finished_q   <= 1'b0;
    end else begin
      if (take_cov_entry) begin
        cov_entry_w_q <= 1'b1;
        cov_take_q    <= (CovBurstW + 1)'(cov_entry_len) + (CovBurstW + 1)'(1);
        cov_bursts_q  <= cov_bursts_q + CovBurstsW'(1);
      end else begin
        if (w_fire && w_last_q) begin
          cov_entry_w_q <= 1'b0;
        end
        if (cov_take) begin
          cov_take_q <= cov_take_q - (CovBurstW + 1)'(1);
        end
      end

      if (cov_take && w_valid_q && !w_fire) begin
        cov_skid_valid_q <= 1'b1;
        cov_skid_q       <= cov_entry_i;
        cov_skid_last_q  <= cov_take_last;
      end else if (!w_valid_q || w_fire) begin
        cov_skid_valid_q <= 1'b0;
      end

      if (take_cov && !cov_entries_left) begin
        cov_header_q <= 1'b1;
      end

      if (cov_done_o) begin
        cov_bursts_q   <= '0;
        cov_resps_q    <= '0;
        cov_header_q   <= 1'b0;
        cov_err_q      <= 1'b0;
        cov_finished_q <= 1'b1;
      end else begin
        if (cov_resp) begin
          cov_resps_q <= cov_resps_q + CovBurstsW'(1);
          cov_err_q   <= cov_err_q || b_error_q;
        end
        if (!cov_wr_i.valid) begin
          cov_finished_q <= 1'b0;
        end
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
  logic bready_q, b_valid_q;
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
  assign cov_resp       = b_valid_q && (b_id_q == AwIdCov);
  assign cov_done_o     = cov_resp && cov_header_q;
  assign cov_err_o      = cov_err_q || b_error_q;
  assign ring_err_o     = b_error_q;
  assign stats_err_o    = b_error_q;
  assign mon_err_o      = b_error_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Beats sent of the burst on W
  logic [7:0] w_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
    end else if (w_fire) begin
      w_beats_q <= w_last_q ? '0 : w_beats_q + 8'(1);
    end
  end

  `GDB_ASSERT_STABLE_UNTIL_READY(AwHeld, m_axi_awvalid_o, m_axi_awready_i, {
                                 m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(WHeld, m_axi_wvalid_o, m_axi_wready_i, {
                                 m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}, clk_i, rst_ni)
  `GDB_ASSERT(OneGrant, $onehot0({take_ring, take_stats, take_mon, take_cov}), clk_i, rst_ni)
  `GDB_ASSERT(KnownBid,
              m_axi_bvalid_i |-> m_axi_bid_i inside {AwIdRing, AwIdStats, AwIdMon, AwIdCov}, clk_i,
              rst_ni)
  `GDB_ASSERT(StatsRespInFlight, stats_resp_o |-> stats_flight_q, clk_i, rst_ni)
  `GDB_ASSERT(MonRespInFlight, mon_resp_o |-> mon_flight_q, clk_i, rst_ni)
  `GDB_ASSERT(StatsHeld, stats_flight_q |-> stats_req_i && $stable(stats_addr_i), clk_i, rst_ni)
  `GDB_ASSERT(MonHeld, mon_flight_q && !mon_resp_o |-> mon_req_i && $stable(mon_block_i), clk_i,
              rst_ni)
  `GDB_ASSERT(Aligned, m_axi_awvalid_o |-> m_axi_awaddr_o[3:0] == '0, clk_i, rst_ni)
  `GDB_ASSERT(AtMost16Beats, m_axi_awvalid_o |-> m_axi_awlen_o <= 8'(CovBurstBeats - 1), clk_i,
              rst_ni)
  `GDB_ASSERT(
      No4kCross,
      m_axi_awvalid_o |-> (13'(m_axi_awaddr_o[11:0]) + 13'({m_axi_awlen_o, 4'b0})) < 13'h1000,
      clk_i, rst_ni)

  // cov bursts
  `GDB_ASSERT(CovTakeOnW, cov_entry_ready_o |-> cov_entry_w_q && source_q == SrcCov, clk_i, rst_ni)
  `GDB_ASSERT(CovHeaderAfterEntries, take_cov && !cov_entries_left |-> cov_resps_q == cov_bursts_q,
              clk_i, rst_ni)
  `GDB_ASSERT(CovRespInFlight, cov_resp |-> cov_header_q || cov_resps_q < cov_bursts_q, clk_i,
              rst_ni)
  `GDB_ASSERT(CovHeaderLast, cov_header_q |-> !cov_entries_left && !cov_entry_w_q, clk_i, rst_ni)
  `GDB_ASSERT(CovHeld, cov_open && !cov_done_o && $past(cov_open) |-> $stable(cov_wr_i), clk_i,
              rst_ni)
  `GDB_ASSERT(
      CovBurstLength,
      w_fire && source_q == SrcCov |-> w_beats_q <= aw_len_q && w_last_q == (w_beats_q == aw_len_q),
      clk_i, rst_ni)
  `GDB_ASSERT(CovEntryBurstFull, cov_entry_w_q && w_fire && w_last_q |-> cov_take_q == '0, clk_i,
              rst_ni)

endmodule
