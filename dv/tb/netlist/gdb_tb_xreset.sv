// -----------------------------------------------------------------------------
// gdb_tb_xreset.sv : gate-level control outputs known after reset
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

// Runs in Icarus on the synthesized netlist at the reduced configuration.
// Every flop starts at X, and with +gdb_sram_x_fill every macro word as well.
// The reset is held for ResetCycles, the inputs stay idle for IdleCycles, and
// then the tile is enabled with its reset defaults and fed element samples
// for +traffic_cycles (TrafficCycles by default) before it is disabled again.
// Every control output is checked for X or Z from the last cycle of reset on,
// and every register read and write response and feeder TUSER and TLAST while
// valid.
module gdb_tb_xreset;

  localparam real HalfPeriod = 1.5625;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 400;
  localparam int TrafficCycles = 3000;
  localparam int DisableCycles = 200;
  localparam int WaitLimit = 2000;

  localparam int NumElem = 4;
  localparam int ElemTdataW = 32;
  localparam int CyclesPerSample = 10;
  localparam int NumCounters = 48;
  localparam int ProgressCycles = 500;

  // Saturation counters behind the analysis coefficient store
  localparam int CntPfbASat = 19;
  localparam int CntFftASat = 20;
  localparam int CntBfmSat = 21;
  localparam int CntCscSat = 26;
  localparam int CntSwSat = 34;
  localparam int CntFftSSat = 35;
  localparam int CntPfbSSat = 36;
  localparam int CntFdlySat = 46;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegFrameCount = 12'h028;
  localparam logic [11:0] RegCounter = 12'h100;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] IrqAll = 32'h1FFF;
  localparam int StatusEnabled = 0;
  localparam int StatusReady = 1;
  localparam int StatusAcquired = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int data_checked = 0;
  int feed_samples = 0;
  int feed_unknown = 0;
  int counter_unknown = 0;
  bit counter_reported[NumCounters];
  bit traffic = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  // Inputs change right after the falling edge, and outputs are sampled a
  // quarter period before the rising edge, so every sample sees the inputs
  // that the next rising edge takes.
  logic [           NumElem-1:0] elem_tvalid = '0;
  logic [NumElem*ElemTdataW-1:0] elem_tdata = '0;
  logic [           NumElem-1:0] elem_tuser = '0;
  logic [           NumElem-1:0] elem_ready_seen = '0;
  logic                          feed_tready = 1'b1;
  logic                          casc_out_tready = 1'b1;

  logic                          awvalid = 1'b0;
  logic [                  11:0] awaddr = '0;
  logic                          wvalid = 1'b0;
  logic [                  31:0] wdata = '0;
  logic                          arvalid = 1'b0;
  logic [                  11:0] araddr = '0;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  // Unused data inputs are tied low and outputs are read through the instance
  gdb_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .irq_o            (),
      .elem_tvalid_i    (elem_tvalid),
      .elem_tready_o    (),
      .elem_tdata_i     (elem_tdata),
      .elem_tuser_i     (elem_tuser),
      .casc_in_tvalid_i (1'b0),
      .casc_in_tready_o (),
      .casc_in_tdata_i  ('0),
      .casc_in_tuser_i  ('0),
      .casc_in_tlast_i  (1'b0),
      .casc_out_tvalid_o(),
      .casc_out_tready_i(casc_out_tready),
      .casc_out_tdata_o (),
      .casc_out_tuser_o (),
      .casc_out_tlast_o (),
      .feed_tvalid_o    (),
      .feed_tready_i    (feed_tready),
      .feed_tdata_o     (),
      .feed_tuser_o     (),
      .feed_tlast_o     (),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (4'hF),
      .s_axil_bvalid_o  (),
      .s_axil_bready_i  (1'b1),
      .s_axil_bresp_o   (),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (),
      .s_axil_araddr_i  (araddr),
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
  function automatic bit unknown(input logic value);
    return value === 1'bx || value === 1'bz;
  endfunction

  function automatic void fail(input string message);
    if (errors < 50) begin
      $display("FAIL cycle %0d: %s", cycle, message);
    end
    errors++;
  endfunction

  function automatic void check(input string name, input logic value);
    checked++;
    if (unknown(value)) begin
      fail({name, " is unknown"});
    end
  endfunction

  function automatic void check_data(input string name, input logic value);
    data_checked++;
    if (unknown(value)) begin
      fail({name, " is unknown while valid"});
    end
  endfunction

  always @(negedge clk) begin
    #(HalfPeriod / 2);
    elem_ready_seen = u_dut.elem_tready_o;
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

    // Responses
    if (u_dut.s_axil_bvalid_o === 1'b1) begin
      check_data("s_axil_bresp_o", ^u_dut.s_axil_bresp_o);
    end
    if (u_dut.s_axil_rvalid_o === 1'b1) begin
      check_data("s_axil_rresp_o", ^u_dut.s_axil_rresp_o);
    end

    // The filter banks read coefficient stores that only a pfb load writes,
    // so feeder data is counted and not checked.
    if (u_dut.feed_tvalid_o === 1'b1 && feed_tready) begin
      feed_samples++;
      if (unknown(^u_dut.feed_tdata_o)) begin
        feed_unknown++;
      end
      check_data("feed_tuser_o", ^u_dut.feed_tuser_o);
      check_data("feed_tlast_o", u_dut.feed_tlast_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // Every lane shows one sample each CyclesPerSample cycles and holds it until
  // it is taken. The first sample carries the frame strobe.
  int sample_index = 0;
  int sample_timer = 0;

  always @(negedge clk) begin
    elem_tvalid = elem_tvalid & ~elem_ready_seen;
    if (traffic && sample_timer == 0 && elem_tvalid == '0) begin
      elem_tvalid = '1;
      for (int lane = 0; lane < NumElem; lane++) begin
        elem_tdata[lane*ElemTdataW+:ElemTdataW] = $urandom & 32'h3FFF_3FFF;
      end
      elem_tuser   = {NumElem{sample_index == 0}};
      sample_index = sample_index + 1;
    end
    sample_timer = (sample_timer + 1) % CyclesPerSample;
    feed_tready = ($urandom % 4) != 0;
    casc_out_tready = ($urandom % 4) != 0;
  end

  // ---------------------------------------------------------------------------
  // Control port
  // ---------------------------------------------------------------------------
  // Each task starts right after a falling edge. A handshake seen at the
  // sampling point completes at the next rising edge.
  task automatic settle();
    #(HalfPeriod / 2);
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    int waited = 0;
    awaddr  = addr;
    wdata   = data;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    while (awvalid || wvalid) begin
      bit aw_taken, w_taken;
      settle();
      aw_taken = awvalid && u_dut.s_axil_awready_o === 1'b1;
      w_taken  = wvalid && u_dut.s_axil_wready_o === 1'b1;
      next_cycle();
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
      if (++waited > WaitLimit) begin
        fail($sformatf("write of %h not taken", addr));
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
    end
    waited = 0;
    settle();
    while (u_dut.s_axil_bvalid_o !== 1'b1 && waited < WaitLimit) begin
      next_cycle();
      settle();
      waited++;
    end
    if (waited >= WaitLimit || u_dut.s_axil_bresp_o !== 2'b00) begin
      fail($sformatf("write of %h answered %b", addr, u_dut.s_axil_bresp_o));
    end
    next_cycle();
  endtask

  // Saturation after the analysis filter follows its unwritten coefficients
  function automatic bit coef_dependent(input logic [11:0] addr);
    int index = (int'(addr) - int'(RegCounter)) / 4;
    if (addr < RegCounter || index >= NumCounters) begin
      return 1'b0;
    end
    case (index)
      CntPfbASat, CntFftASat, CntBfmSat, CntCscSat, CntSwSat, CntFftSSat, CntPfbSSat, CntFdlySat:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void check_read(input logic [11:0] addr, input logic [31:0] data);
    int index = (int'(addr) - int'(RegCounter)) / 4;
    data_checked++;
    if (!unknown(^data)) begin
      return;
    end
    if (!coef_dependent(addr)) begin
      fail($sformatf("read of %h returns %h", addr, data));
    end else begin
      counter_unknown++;
      if (!counter_reported[index]) begin
        $display("cycle %0d: counter %0d reads %h", cycle, index, data);
        counter_reported[index] = 1'b1;
      end
    end
  endfunction

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    int waited = 0;
    araddr  = addr;
    arvalid = 1'b1;
    settle();
    while (u_dut.s_axil_arready_o !== 1'b1 && waited < WaitLimit) begin
      next_cycle();
      settle();
      waited++;
    end
    next_cycle();
    arvalid = 1'b0;
    settle();
    while (u_dut.s_axil_rvalid_o !== 1'b1 && waited < WaitLimit) begin
      next_cycle();
      settle();
      waited++;
    end
    data = u_dut.s_axil_rdata_o;
    check_read(addr, data);
    if (waited >= WaitLimit || u_dut.s_axil_rresp_o !== 2'b00) begin
      fail($sformatf("read of %h answered %b", addr, u_dut.s_axil_rresp_o));
    end
    next_cycle();
  endtask

  task automatic wait_status(input int bit_index, input string name);
    logic [31:0] status = '0;
    int start = cycle;
    while (status[bit_index] !== 1'b1 && cycle - start < WaitLimit) begin
      reg_read(RegStatus, status);
    end
    if (status[bit_index] !== 1'b1) begin
      fail({"STATUS never showed ", name});
    end else begin
      $display("cycle %0d: %s", cycle, name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (cycle % ProgressCycles == 0) begin
      $display("cycle %0d: %0d errors", cycle, errors);
      $fflush();
    end
  end

  int traffic_cycles = TrafficCycles;

  initial begin
    logic [31:0] value;

    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) @(posedge clk);
    $display("cycle %0d: idle phase done, %0d errors", cycle, errors);

    // Enable with reset defaults
    next_cycle();
    wait_status(StatusReady, "READY");
    reg_write(RegIrqEnable, IrqAll);
    reg_write(RegCtrl, CtrlEnable);
    wait_status(StatusEnabled, "ENABLED");
    traffic = 1'b1;

    // Register reads beside the streams
    while (cycle < ResetCycles + IdleCycles + traffic_cycles) begin
      reg_read(RegStatus, value);
      reg_read(RegFrameCount, value);
      reg_read(RegIrqStatus, value);
      reg_write(RegIrqStatus, value);
      for (int index = 0; index < NumCounters; index++) begin
        reg_read(RegCounter + 12'(4 * index), value);
      end
    end
    reg_read(RegStatus, value);
    if (value[StatusAcquired] !== 1'b1) begin
      fail("STATUS does not show ACQUIRED");
    end
    if (feed_samples == 0) begin
      fail("no feeder sample left the tile");
    end
    $display("cycle %0d: traffic phase done, %0d element samples, %0d feeder samples", cycle,
             sample_index, feed_samples);

    // Disable in mid-step
    reg_write(RegCtrl, '0);
    traffic = 1'b0;
    repeat (DisableCycles) next_cycle();

    next_cycle();
    $display("%0d feeder samples with unknown data", feed_unknown);
    $display("%0d saturation counter reads unknown", counter_unknown);
    if (errors == 0) begin
      $display("PASS %0d control output samples and %0d data samples known, %0d cycles", checked,
               data_checked, cycle);
    end else begin
      $display("FAIL %0d unknown or wrong samples", errors);
    end
    $finish;
  end

endmodule
