// -----------------------------------------------------------------------------
// gdb_tb_sva.sv : port and unit stream assertions bound to gdb_top
// -----------------------------------------------------------------------------

module gdb_tb_sva
  import gdb_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic      [           NumElem-1:0] elem_tvalid_i,
    input logic      [           NumElem-1:0] elem_tready_o,
    input logic      [NumElem*ElemTdataW-1:0] elem_tdata_i,
    input logic      [           NumElem-1:0] elem_tuser_i,
    input logic                               casc_in_tvalid_i,
    input logic                               casc_in_tready_o,
    input logic      [        CascTdataW-1:0] casc_in_tdata_i,
    input logic      [        CascTuserW-1:0] casc_in_tuser_i,
    input logic                               casc_in_tlast_i,
    input logic                               casc_out_tvalid_o,
    input logic                               casc_out_tready_i,
    input logic      [        CascTdataW-1:0] casc_out_tdata_o,
    input logic      [        CascTuserW-1:0] casc_out_tuser_o,
    input logic                               casc_out_tlast_o,
    input logic                               feed_tvalid_o,
    input logic                               feed_tready_i,
    input logic      [        FeedTdataW-1:0] feed_tdata_o,
    input logic      [        FeedTuserW-1:0] feed_tuser_o,
    input logic                               feed_tlast_o,
    input logic                               enable_i,
    input logic                               s_axil_awvalid_i,
    input logic                               s_axil_awready_o,
    input logic      [         AxilAddrW-1:0] s_axil_awaddr_i,
    input logic                               s_axil_wvalid_i,
    input logic                               s_axil_wready_o,
    input logic      [         AxilDataW-1:0] s_axil_wdata_i,
    input logic      [       AxilDataW/8-1:0] s_axil_wstrb_i,
    input logic                               s_axil_bvalid_o,
    input logic                               s_axil_bready_i,
    input logic      [                   1:0] s_axil_bresp_o,
    input logic                               s_axil_arvalid_i,
    input logic                               s_axil_arready_o,
    input logic      [         AxilAddrW-1:0] s_axil_araddr_i,
    input logic                               s_axil_rvalid_o,
    input logic                               s_axil_rready_i,
    input logic      [         AxilDataW-1:0] s_axil_rdata_o,
    input logic      [                   1:0] s_axil_rresp_o,
    input logic                               m_axi_awvalid_o,
    input logic                               m_axi_awready_i,
    input logic      [            AxiIdW-1:0] m_axi_awid_o,
    input logic      [          AxiAddrW-1:0] m_axi_awaddr_o,
    input logic      [                   7:0] m_axi_awlen_o,
    input logic      [                   2:0] m_axi_awsize_o,
    input logic      [                   1:0] m_axi_awburst_o,
    input logic                               m_axi_wvalid_o,
    input logic                               m_axi_wready_i,
    input logic      [          AxiDataW-1:0] m_axi_wdata_o,
    input logic      [          AxiStrbW-1:0] m_axi_wstrb_o,
    input logic                               m_axi_wlast_o,
    input logic                               m_axi_bvalid_i,
    input logic                               m_axi_bready_o,
    input logic      [            AxiIdW-1:0] m_axi_bid_i,
    input logic      [                   1:0] m_axi_bresp_i,
    input logic                               m_axi_arvalid_o,
    input logic                               m_axi_arready_i,
    input logic      [            AxiIdW-1:0] m_axi_arid_o,
    input logic      [          AxiAddrW-1:0] m_axi_araddr_o,
    input logic      [                   7:0] m_axi_arlen_o,
    input logic      [                   2:0] m_axi_arsize_o,
    input logic      [                   1:0] m_axi_arburst_o,
    input logic                               m_axi_rvalid_i,
    input logic                               m_axi_rready_o,
    input logic      [            AxiIdW-1:0] m_axi_rid_i,
    input logic      [          AxiDataW-1:0] m_axi_rdata_i,
    input logic      [                   1:0] m_axi_rresp_i,
    input logic                               m_axi_rlast_i,
    // unit outputs
    input logic                               bfm_valid_i,
    input gdb_beat_t                          bfm_beat_i,
    input logic                               csc_valid_i,
    input gdb_beat_t                          csc_beat_i,
    input logic                               sw_valid_i,
    input gdb_pair_t                          sw_pair_i
);

  import "DPI-C" function void tb_error();

  // Failures are counted by the testbench, which fails the test at the end;
  // only the first few are printed.
  int unsigned failures = 0;

  function automatic void report(input string msg);
    failures++;
    tb_error();
    if (failures <= 20) $display("ERROR: [%0t] %m %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset as the logic sees it
  // ---------------------------------------------------------------------------
  // The synchronizer samples rst_ni on both edges, so the logic enters and
  // leaves reset at the second rising edge after rst_ni changes. Until it
  // enters, its ports run and complete transfers as usual.
  logic rst_sample_q, tile_rst_n_q;

  always_ff @(posedge clk_i) begin
    rst_sample_q <= rst_ni;
    tile_rst_n_q <= rst_sample_q;
  end

  // Checks start once two edges in a row have sampled rst_ni low. The
  // synchronizer powers up at random and holds a known reset only from then.
  bit rst_low_q = 1'b0;
  bit reset_applied = 1'b0;

  always @(posedge clk_i) begin
    rst_low_q <= !rst_ni;
    if (!rst_ni && rst_low_q) reset_applied <= 1'b1;
  end

  logic in_reset;
  assign in_reset = reset_applied && !tile_rst_n_q;

  logic any_out_handshake;
  assign any_out_handshake = (|elem_tready_o) || casc_in_tready_o || casc_out_tvalid_o ||
      feed_tvalid_o || s_axil_awready_o || s_axil_wready_o || s_axil_bvalid_o ||
      s_axil_arready_o || s_axil_rvalid_o || m_axi_awvalid_o || m_axi_wvalid_o ||
      m_axi_bready_o || m_axi_arvalid_o || m_axi_rready_o;

  logic [13:0] reset_outputs;
  assign reset_outputs = {
    |elem_tready_o,
    casc_in_tready_o,
    casc_out_tvalid_o,
    feed_tvalid_o,
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_bvalid_o,
    s_axil_arready_o,
    s_axil_rvalid_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o
  };

  IdleInReset :
  assert property (@(posedge clk_i) in_reset |-> !any_out_handshake)
  else begin
    report($sformatf(
           "outputs high during reset (elem_tready casc_in_tready casc_out_tvalid feed_tvalid awready wready bvalid arready rvalid m_awvalid m_wvalid m_bready m_arvalid m_rready): %b",
           reset_outputs
           ));
  end

  // ---------------------------------------------------------------------------
  // Payload held until accepted
  // ---------------------------------------------------------------------------
  // Inputs are driven by testbench models that reset with rst_ni, and
  // outputs hold until the logic itself enters reset
  `define GDB_TB_HOLD(Name, valid, ready, payload, rst_n) \
  Name : assert property (@(posedge clk_i) disable iff (!(rst_n) || !reset_applied) \
      (valid) && !(ready) |=> (valid) && $stable(payload)) \
  else begin \
    report($sformatf(`"Name: payload changed or valid dropped before acceptance`")); \
  end

  `GDB_TB_HOLD(HoldAxilAw, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i, rst_ni)
  `GDB_TB_HOLD(HoldAxilW, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i},
               rst_ni)
  `GDB_TB_HOLD(HoldAxilB, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, tile_rst_n_q)
  `GDB_TB_HOLD(HoldAxilAr, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i, rst_ni)
  `GDB_TB_HOLD(HoldAxilR, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o},
               tile_rst_n_q)
  `GDB_TB_HOLD(HoldAxiAw, m_axi_awvalid_o, m_axi_awready_i, {
               m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o},
               tile_rst_n_q)
  `GDB_TB_HOLD(HoldAxiW, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                          m_axi_wlast_o}, tile_rst_n_q)
  `GDB_TB_HOLD(HoldAxiB, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i}, rst_ni)
  `GDB_TB_HOLD(HoldAxiAr, m_axi_arvalid_o, m_axi_arready_i, {
               m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o},
               tile_rst_n_q)
  `GDB_TB_HOLD(HoldAxiR, m_axi_rvalid_i, m_axi_rready_o, {m_axi_rid_i, m_axi_rdata_i,
                                                          m_axi_rresp_i, m_axi_rlast_i}, rst_ni)
  `GDB_TB_HOLD(HoldCascIn, casc_in_tvalid_i, casc_in_tready_o, {casc_in_tdata_i, casc_in_tuser_i,
                                                                casc_in_tlast_i}, rst_ni)
  `GDB_TB_HOLD(HoldCascOut, casc_out_tvalid_o, casc_out_tready_i, {
               casc_out_tdata_o, casc_out_tuser_o, casc_out_tlast_o}, tile_rst_n_q)
  `GDB_TB_HOLD(HoldFeed, feed_tvalid_o, feed_tready_i, {feed_tdata_o, feed_tuser_o, feed_tlast_o},
               tile_rst_n_q)

  for (genvar e = 0; e < NumElem; e++) begin : g_elem_hold
    `GDB_TB_HOLD(HoldElem, elem_tvalid_i[e], elem_tready_o[e], {
                 elem_tdata_i[ElemTdataW*e+:ElemTdataW], elem_tuser_i[e]}, rst_ni)
  end

  `undef GDB_TB_HOLD

  // ---------------------------------------------------------------------------
  // Cascade streams: 1,152 beats per step in slot order
  // ---------------------------------------------------------------------------
  gdb_ctag_t casc_in_tag, casc_out_tag;
  assign casc_in_tag  = casc_in_tuser_i;
  assign casc_out_tag = casc_out_tuser_o;

  logic [BeatW-1:0] casc_in_count_q, casc_out_count_q;
  logic casc_out_held_q;

  // A beat held across the disable ends its step, also when the enable is
  // set again before it is taken
  always_ff @(posedge clk_i or negedge tile_rst_n_q) begin
    if (!tile_rst_n_q) begin
      casc_in_count_q  <= '0;
      casc_out_count_q <= '0;
      casc_out_held_q  <= 1'b0;
    end else begin
      if (casc_in_tvalid_i && casc_in_tready_o) begin
        casc_in_count_q <= casc_in_tlast_i ? '0 : casc_in_tag.beat + 1'b1;
      end
      if (casc_out_tvalid_o && casc_out_tready_i) begin
        casc_out_count_q <= (casc_out_tlast_o || !enable_i || casc_out_held_q) ? '0 :
            casc_out_count_q + 1'b1;
        casc_out_held_q <= 1'b0;
      end else if (!enable_i) begin
        casc_out_held_q <= casc_out_tvalid_o;
        if (!casc_out_tvalid_o) casc_out_count_q <= '0;
      end
    end
  end

  // An upstream tile disabled in mid-step cuts its step short, so a beat 0
  // may come before the last beat (interface section 1.3)
  CascInOrder :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      casc_in_tvalid_i && casc_in_tready_o |->
      (casc_in_tag.beat == casc_in_count_q || casc_in_tag.beat == '0) &&
      casc_in_tlast_i == (casc_in_tag.beat == BeatW'(NumBeats - 1)))
  else begin
    report($sformatf(
           "casc_in beat %0d (TLAST %0b) where beat %0d was due",
           casc_in_tag.beat,
           casc_in_tlast_i,
           casc_in_count_q
           ));
  end

  CascOutOrder :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      casc_out_tvalid_o && casc_out_tready_i |->
      casc_out_tag.beat == casc_out_count_q &&
      casc_out_tlast_o == (casc_out_count_q == BeatW'(NumBeats - 1)))
  else begin
    report($sformatf(
           "casc_out beat %0d (TLAST %0b) where beat %0d was due",
           casc_out_tag.beat,
           casc_out_tlast_o,
           casc_out_count_q
           ));
  end

  // ---------------------------------------------------------------------------
  // Feeder stream: TLAST every 1,024 samples of an acquisition
  // ---------------------------------------------------------------------------
  logic [$clog2(FeedHop)-1:0] feed_count_q;
  logic feed_held_q;

  // A disable ends the step without TLAST once the held sample is taken, also
  // when the enable is set again before it is taken
  always_ff @(posedge clk_i or negedge tile_rst_n_q) begin
    if (!tile_rst_n_q) begin
      feed_count_q <= '0;
      feed_held_q  <= 1'b0;
    end else if (feed_tvalid_o && feed_tready_i) begin
      feed_count_q <= (!enable_i || feed_held_q) ? '0 : feed_count_q + 1'b1;
      feed_held_q  <= 1'b0;
    end else if (!enable_i) begin
      feed_held_q <= feed_tvalid_o;
      if (!feed_tvalid_o) feed_count_q <= '0;
    end
  end

  FeedLast :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      feed_tvalid_o && feed_tready_i |-> feed_tlast_o == (feed_count_q == '1))
  else begin
    report($sformatf("feeder TLAST %0b on sample %0d of a step", feed_tlast_o, feed_count_q));
  end

  // ---------------------------------------------------------------------------
  // Unit streams: every beat once per step, in slot order
  // ---------------------------------------------------------------------------
  logic [BeatW-1:0] bfm_count_q, csc_count_q;
  logic [StepW-1:0] bfm_step_q, csc_step_q;
  logic [ BinW-2:0] sw_count_q;
  logic [StepW-1:0] sw_step_q;

  always_ff @(posedge clk_i or negedge tile_rst_n_q) begin
    if (!tile_rst_n_q) begin
      bfm_count_q <= '0;
      csc_count_q <= '0;
      sw_count_q  <= '0;
      bfm_step_q  <= '0;
      csc_step_q  <= '0;
      sw_step_q   <= '0;
    end else begin
      // A disable flushes the streams in mid-step
      if (bfm_valid_i) begin
        bfm_count_q <= (bfm_count_q == BeatW'(NumBeats - 1)) ? '0 : bfm_count_q + 1'b1;
        bfm_step_q  <= bfm_beat_i.tag.step;
      end else if (!enable_i) begin
        bfm_count_q <= '0;
      end
      if (csc_valid_i) begin
        csc_count_q <= (csc_count_q == BeatW'(NumBeats - 1)) ? '0 : csc_count_q + 1'b1;
        csc_step_q  <= csc_beat_i.tag.step;
      end else if (!enable_i) begin
        csc_count_q <= '0;
      end
      if (sw_valid_i) begin
        sw_count_q <= sw_count_q + 1'b1;
        sw_step_q  <= sw_pair_i.tag.step;
      end else if (!enable_i) begin
        sw_count_q <= '0;
      end
    end
  end

  BfmOrder :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      bfm_valid_i |-> bfm_beat_i.tag.beat == bfm_count_q &&
      (bfm_count_q == '0 || bfm_beat_i.tag.step == bfm_step_q))
  else begin
    report($sformatf(
           "bfm beat %0d of step %0d where beat %0d of step %0d was due",
           bfm_beat_i.tag.beat,
           bfm_beat_i.tag.step,
           bfm_count_q,
           bfm_step_q
           ));
  end

  BfmBurst :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      bfm_valid_i && bfm_count_q != BeatW'(NumBeats - 1) && enable_i |=> bfm_valid_i || !enable_i)
  else begin
    report($sformatf("bfm step broken off after beat %0d", bfm_count_q - 1'b1));
  end

  CscOrder :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      csc_valid_i |-> csc_beat_i.tag.beat == csc_count_q &&
      (csc_count_q == '0 || csc_beat_i.tag.step == csc_step_q))
  else begin
    report($sformatf(
           "csc beat %0d of step %0d where beat %0d of step %0d was due",
           csc_beat_i.tag.beat,
           csc_beat_i.tag.step,
           csc_count_q,
           csc_step_q
           ));
  end

  SwOrder :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      sw_valid_i |-> sw_pair_i.index == sw_count_q &&
      (sw_count_q == '0 || sw_pair_i.tag.step == sw_step_q))
  else begin
    report($sformatf(
           "switch index %0d of step %0d where %0d of step %0d was due",
           sw_pair_i.index,
           sw_pair_i.tag.step,
           sw_count_q,
           sw_step_q
           ));
  end

  SwBurst :
  assert property (@(posedge clk_i) disable iff (!tile_rst_n_q || !reset_applied)
      sw_valid_i && sw_count_q != '1 && enable_i |=> sw_valid_i || !enable_i)
  else begin
    report($sformatf("switch step broken off after index %0d", sw_count_q - 1'b1));
  end

endmodule
