// -----------------------------------------------------------------------------
// gdb_tb_tile.sv : one chip with its memory model and control driver
// -----------------------------------------------------------------------------

module gdb_tb_tile
  import gdb_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    output logic                                  irq_o,
    input  logic [   NumElem-1:0]                 elem_tvalid_i,
    output logic [   NumElem-1:0]                 elem_tready_o,
    input  logic [   NumElem-1:0][ElemTdataW-1:0] elem_tdata_i,
    input  logic [   NumElem-1:0]                 elem_tuser_i,
    input  logic                                  casc_in_tvalid_i,
    output logic                                  casc_in_tready_o,
    input  logic [CascTdataW-1:0]                 casc_in_tdata_i,
    input  logic [CascTuserW-1:0]                 casc_in_tuser_i,
    input  logic                                  casc_in_tlast_i,
    output logic                                  casc_out_tvalid_o,
    input  logic                                  casc_out_tready_i,
    output logic [CascTdataW-1:0]                 casc_out_tdata_o,
    output logic [CascTuserW-1:0]                 casc_out_tuser_o,
    output logic                                  casc_out_tlast_o,
    output logic                                  feed_tvalid_o,
    input  logic                                  feed_tready_i,
    output logic [FeedTdataW-1:0]                 feed_tdata_o,
    output logic [FeedTuserW-1:0]                 feed_tuser_o,
    output logic                                  feed_tlast_o
);

  // ---------------------------------------------------------------------------
  // Control and memory buses
  // ---------------------------------------------------------------------------
  logic axil_awvalid;
  logic axil_awready;
  logic [AxilAddrW-1:0] axil_awaddr;
  logic axil_wvalid;
  logic axil_wready;
  logic [AxilDataW-1:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [AxilAddrW-1:0] axil_araddr;
  logic axil_rvalid;
  logic axil_rready;
  logic [AxilDataW-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axi_awvalid, axi_awready;
  logic [AxiIdW-1:0] axi_awid;
  logic [AxiAddrW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid, axi_wready;
  logic [AxiDataW-1:0] axi_wdata;
  logic [AxiStrbW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid, axi_bready;
  logic [AxiIdW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid, axi_arready;
  logic [AxiIdW-1:0] axi_arid;
  logic [AxiAddrW-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid, axi_rready;
  logic [AxiIdW-1:0] axi_rid;
  logic [AxiDataW-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  gdb_top u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .irq_o            (irq_o),
      .elem_tvalid_i    (elem_tvalid_i),
      .elem_tready_o    (elem_tready_o),
      .elem_tdata_i     (elem_tdata_i),
      .elem_tuser_i     (elem_tuser_i),
      .casc_in_tvalid_i (casc_in_tvalid_i),
      .casc_in_tready_o (casc_in_tready_o),
      .casc_in_tdata_i  (casc_in_tdata_i),
      .casc_in_tuser_i  (casc_in_tuser_i),
      .casc_in_tlast_i  (casc_in_tlast_i),
      .casc_out_tvalid_o(casc_out_tvalid_o),
      .casc_out_tready_i(casc_out_tready_i),
      .casc_out_tdata_o (casc_out_tdata_o),
      .casc_out_tuser_o (casc_out_tuser_o),
      .casc_out_tlast_o (casc_out_tlast_o),
      .feed_tvalid_o    (feed_tvalid_o),
      .feed_tready_i    (feed_tready_i),
      .feed_tdata_o     (feed_tdata_o),
      .feed_tuser_o     (feed_tuser_o),
      .feed_tlast_o     (feed_tlast_o),
      .s_axil_awvalid_i (axil_awvalid),
      .s_axil_awready_o (axil_awready),
      .s_axil_awaddr_i  (axil_awaddr),
      .s_axil_wvalid_i  (axil_wvalid),
      .s_axil_wready_o  (axil_wready),
      .s_axil_wdata_i   (axil_wdata),
      .s_axil_wstrb_i   (axil_wstrb),
      .s_axil_bvalid_o  (axil_bvalid),
      .s_axil_bready_i  (axil_bready),
      .s_axil_bresp_o   (axil_bresp),
      .s_axil_arvalid_i (axil_arvalid),
      .s_axil_arready_o (axil_arready),
      .s_axil_araddr_i  (axil_araddr),
      .s_axil_rvalid_o  (axil_rvalid),
      .s_axil_rready_i  (axil_rready),
      .s_axil_rdata_o   (axil_rdata),
      .s_axil_rresp_o   (axil_rresp),
      .m_axi_awvalid_o  (axi_awvalid),
      .m_axi_awready_i  (axi_awready),
      .m_axi_awid_o     (axi_awid),
      .m_axi_awaddr_o   (axi_awaddr),
      .m_axi_awlen_o    (axi_awlen),
      .m_axi_awsize_o   (axi_awsize),
      .m_axi_awburst_o  (axi_awburst),
      .m_axi_wvalid_o   (axi_wvalid),
      .m_axi_wready_i   (axi_wready),
      .m_axi_wdata_o    (axi_wdata),
      .m_axi_wstrb_o    (axi_wstrb),
      .m_axi_wlast_o    (axi_wlast),
      .m_axi_bvalid_i   (axi_bvalid),
      .m_axi_bready_o   (axi_bready),
      .m_axi_bid_i      (axi_bid),
      .m_axi_bresp_i    (axi_bresp),
      .m_axi_arvalid_o  (axi_arvalid),
      .m_axi_arready_i  (axi_arready),
      .m_axi_arid_o     (axi_arid),
      .m_axi_araddr_o   (axi_araddr),
      .m_axi_arlen_o    (axi_arlen),
      .m_axi_arsize_o   (axi_arsize),
      .m_axi_arburst_o  (axi_arburst),
      .m_axi_rvalid_i   (axi_rvalid),
      .m_axi_rready_o   (axi_rready),
      .m_axi_rid_i      (axi_rid),
      .m_axi_rdata_i    (axi_rdata),
      .m_axi_rresp_i    (axi_rresp),
      .m_axi_rlast_i    (axi_rlast)
  );

  gdb_tb_edge_mon u_edge_mon (
      .clk_i            (clk_i),
      .casc_in_tready_i (casc_in_tready_o),
      .casc_out_tvalid_i(casc_out_tvalid_o),
      .casc_out_tdata_i (casc_out_tdata_o),
      .casc_out_tuser_i (casc_out_tuser_o),
      .casc_out_tlast_i (casc_out_tlast_o),
      .feed_tvalid_i    (feed_tvalid_o),
      .feed_tdata_i     (feed_tdata_o),
      .feed_tuser_i     (feed_tuser_o),
      .feed_tlast_i     (feed_tlast_o)
  );

  gdb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .awid_i   (axi_awid),
      .awaddr_i (axi_awaddr),
      .awlen_i  (axi_awlen),
      .awsize_i (axi_awsize),
      .awburst_i(axi_awburst),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .wlast_i  (axi_wlast),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .bid_o    (axi_bid),
      .bresp_o  (axi_bresp),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .arid_i   (axi_arid),
      .araddr_i (axi_araddr),
      .arlen_i  (axi_arlen),
      .arsize_i (axi_arsize),
      .arburst_i(axi_arburst),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready),
      .rid_o    (axi_rid),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast)
  );

  gdb_axil_drv u_drv (
      .clk_i    (clk_i),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .awaddr_o (axil_awaddr),
      .wvalid_o (axil_wvalid),
      .wready_i (axil_wready),
      .wdata_o  (axil_wdata),
      .wstrb_o  (axil_wstrb),
      .bvalid_i (axil_bvalid),
      .bready_o (axil_bready),
      .bresp_i  (axil_bresp),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .araddr_o (axil_araddr),
      .rvalid_i (axil_rvalid),
      .rready_o (axil_rready),
      .rdata_i  (axil_rdata),
      .rresp_i  (axil_rresp)
  );

  // ---------------------------------------------------------------------------
  // Power-up
  // ---------------------------------------------------------------------------
  // The reset synchronizer powers up at random and passes rst_ni only after
  // two edges, so the chip's own assertions are held off until two edges in a
  // row have sampled rst_ni low.
  initial begin : power_up
    int low_edges;
    $assertoff(0, u_dut);
    low_edges = 0;
    while (low_edges < 2) begin
      @(posedge clk_i);
      low_edges = rst_ni ? 0 : low_edges + 1;
    end
    @(negedge clk_i);
    $asserton(0, u_dut);
  end

endmodule
