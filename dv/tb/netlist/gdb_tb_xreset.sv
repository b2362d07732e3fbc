// -----------------------------------------------------------------------------
// gdb_tb_xreset.sv : gate-level control outputs known after reset
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

// Runs in Icarus on the synthesized netlist. Every flop starts at X. Inputs
// are idle, the reset is held for ResetCycles and then released, and every
// control output is checked for X or Z from the last cycle of reset on.
module gdb_tb_xreset;

  localparam real HalfPeriod = 1.5625;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checked = 0;

  always #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  // Data inputs are tied low and outputs are read through the instance, so
  // the testbench needs no widths of its own.
  gdb_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .irq_o            (),
      .elem_tvalid_i    ('0),
      .elem_tready_o    (),
      .elem_tdata_i     ('0),
      .elem_tuser_i     ('0),
      .casc_in_tvalid_i (1'b0),
      .casc_in_tready_o (),
      .casc_in_tdata_i  ('0),
      .casc_in_tuser_i  ('0),
      .casc_in_tlast_i  (1'b0),
      .casc_out_tvalid_o(),
      .casc_out_tready_i(1'b1),
      .casc_out_tdata_o (),
      .casc_out_tuser_o (),
      .casc_out_tlast_o (),
      .feed_tvalid_o    (),
      .feed_tready_i    (1'b1),
      .feed_tdata_o     (),
      .feed_tuser_o     (),
      .feed_tlast_o     (),
      .s_axil_awvalid_i (1'b0),
      .s_axil_awready_o (),
      .s_axil_awaddr_i  ('0),
      .s_axil_wvalid_i  (1'b0),
      .s_axil_wready_o  (),
      .s_axil_wdata_i   ('0),
      .s_axil_wstrb_i   ('0),
      .s_axil_bvalid_o  (),
      .s_axil_bready_i  (1'b1),
      .s_axil_bresp_o   (),
      .s_axil_arvalid_i (1'b0),
      .s_axil_arready_o (),
      .s_axil_araddr_i  ('0),
      .s_axil_rvalid_o  (),
      .s_axil_rready_i  (1'b1),
      .s_axil_rdata_o   (),
      .s_axil_rresp_o   (),
      .m_axi_awvalid_o  (),
      .m_axi_awready_i  (1'b1),
      .m_axi_awid_o     (),
      .m_axi_awaddr_o   (),
      .m_axi_awlen_o    (),
      .m_axi_awsize_o   (),
      .m_axi_awburst_o  (),
      .m_axi_wvalid_o   (),
      .m_axi_wready_i   (1'b1),
      .m_axi_wdata_o    (),
      .m_axi_wstrb_o    (),
      .m_axi_wlast_o    (),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (),
      .m_axi_bid_i      ('0),
      .m_axi_bresp_i    ('0),
      .m_axi_arvalid_o  (),
      .m_axi_arready_i  (1'b1),
      .m_axi_arid_o     (),
      .m_axi_araddr_o   (),
      .m_axi_arlen_o    (),
      .m_axi_arsize_o   (),
      .m_axi_arburst_o  (),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (),
      .m_axi_rid_i      ('0),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    ('0),
      .m_axi_rlast_i    (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A reduction XOR turns any X or Z bit of a bus into X
  task automatic check(input string name, input logic value);
    checked++;
    if (value === 1'bx || value === 1'bz) begin
      if (errors < 50) begin
        $display("FAIL cycle %0d: %s is unknown", cycle, name);
      end
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (cycle >= ResetCycles - 1) begin
      check("elem_tready_o", ^u_dut.elem_tready_o);
      check("casc_in_tready_o", u_dut.casc_in_tready_o);
      check("casc_out_tvalid_o", u_dut.casc_out_tvalid_o);
      check("feed_tvalid_o", u_dut.feed_tvalid_o);
      check("s_axil_awready_o", u_dut.s_axil_awready_o);
      check("s_axil_wready_o", u_dut.s_axil_wready_o);
      check("s_axil_bvalid_o", u_dut.s_axil_bvalid_o);
      check("s_axil_arready_o", u_dut.s_axil_arready_o);
      check("s_axil_rvalid_o", u_dut.s_axil_rvalid_o);
      check("m_axi_awvalid_o", u_dut.m_axi_awvalid_o);
      check("m_axi_wvalid_o", u_dut.m_axi_wvalid_o);
      check("m_axi_bready_o", u_dut.m_axi_bready_o);
      check("m_axi_arvalid_o", u_dut.m_axi_arvalid_o);
      check("m_axi_rready_o", u_dut.m_axi_rready_o);
      check("irq_o", u_dut.irq_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (ResetCycles) begin
      @(posedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);
    if (errors == 0) begin
      $display("PASS %0d control output samples known, %0d cycles after reset", checked,
               CheckCycles);
    end else begin
      $display("FAIL %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule
