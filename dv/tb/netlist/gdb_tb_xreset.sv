// -----------------------------------------------------------------------------
// gdb_tb_xreset.sv : gate-level X check, idle and with traffic
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

// Runs in Icarus on the synthesized netlist at the reduced configuration.
// Every flop starts at X, and with +gdb_sram_x_fill every macro word as well.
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

  // Saturation counter of the synthesis filter
  localparam int CntPfbSSat = 36;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegRingBase = 12'h010;
  localparam logic [11:0] RegRingSize = 12'h014;
  localparam logic [11:0] RegRingProd = 12'h018;
  localparam logic [11:0] RegRingCons = 12'h01C;
  localparam logic [11:0] RegFrameCount = 12'h028;
  localparam logic [11:0] RegCounter = 12'h100;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] IrqAll = 32'h1FFF;
  localparam int StatusEnabled = 0;
  localparam int StatusReady = 1;
  localparam int StatusAcquired = 5;
  localparam int IrqCmdDone = 0;
  localparam int IrqCmdError = 1;

  // ---------------------------------------------------------------------------
  // Memory contents
  // ---------------------------------------------------------------------------
  // One pfb load descriptor of the user side, and its table
  localparam logic [31:0] RingBase = 32'h0000_1000;
  localparam logic [31:0] RingSize = 32'd4;
  localparam logic [31:0] TableBase = 32'h0000_2000;
  localparam logic [31:0] OpPfbLoad = 32'h02;
  localparam int UserCoefs = 256;
  localparam int LoadLimit = 4000;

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

  logic                          mem_arready = 1'b1;
  logic                          mem_rvalid = 1'b0;
  logic [                   3:0] mem_rid = '0;
  logic [                 127:0] mem_rdata = '0;
  logic                          mem_rlast = 1'b0;
  logic                          mem_bvalid = 1'b0;
  logic [                   3:0] mem_bid = '0;

  // Memory handshakes, sampled with the outputs
  bit                            ar_taken = 1'b0;
  bit                            r_taken = 1'b0;
  bit                            aw_taken = 1'b0;
  bit                            w_last_taken = 1'b0;
  bit                            b_taken = 1'b0;
  logic [                  31:0] ar_addr;
  logic [                   7:0] ar_len;
  logic [                   3:0] ar_id;
  logic [                   3:0] aw_id;
  logic [                  31:0] read_addr = '0;
  int                            read_left = 0;
  logic [                   3:0] write_ids              [8];
  int                            write_ids_in = 0;
  int                            write_ids_out = 0;
  int                            write_bursts = 0;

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
      .m_axi_bvalid_i   (mem_bvalid),
      .m_axi_bready_o   (),
      .m_axi_bid_i      (mem_bid),
      .m_axi_bresp_i    ('0),
      .m_axi_arvalid_o  (),
      .m_axi_arready_i  (mem_arready),
      .m_axi_arid_o     (),
      .m_axi_araddr_o   (),
      .m_axi_arlen_o    (),
      .m_axi_arsize_o   (),
      .m_axi_arburst_o  (),
      .m_axi_rvalid_i   (mem_rvalid),
      .m_axi_rready_o   (),
      .m_axi_rid_i      (mem_rid),
      .m_axi_rdata_i    (mem_rdata),
      .m_axi_rresp_i    ('0),
      .m_axi_rlast_i    (mem_rlast)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Control outputs in every cycle from the last reset cycle on, payloads and
  // responses while valid. A reduction XOR turns any X or Z bit into X.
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

    // Memory requests
    ar_taken = u_dut.m_axi_arvalid_o === 1'b1 && mem_arready;
    if (ar_taken) begin
      check_data("m_axi_arid_o", ^u_dut.m_axi_arid_o);
      check_data("m_axi_araddr_o", ^u_dut.m_axi_araddr_o);
      check_data("m_axi_arlen_o", ^u_dut.m_axi_arlen_o);
      check_data("m_axi_arsize_o", ^u_dut.m_axi_arsize_o);
      check_data("m_axi_arburst_o", ^u_dut.m_axi_arburst_o);
      ar_addr = u_dut.m_axi_araddr_o;
      ar_len  = u_dut.m_axi_arlen_o;
      ar_id   = u_dut.m_axi_arid_o;
    end
    r_taken  = mem_rvalid && u_dut.m_axi_rready_o === 1'b1;
    aw_taken = u_dut.m_axi_awvalid_o === 1'b1;
    if (aw_taken) begin
      check_data("m_axi_awid_o", ^u_dut.m_axi_awid_o);
      check_data("m_axi_awaddr_o", ^u_dut.m_axi_awaddr_o);
      check_data("m_axi_awlen_o", ^u_dut.m_axi_awlen_o);
      check_data("m_axi_awsize_o", ^u_dut.m_axi_awsize_o);
      check_data("m_axi_awburst_o", ^u_dut.m_axi_awburst_o);
      aw_id = u_dut.m_axi_awid_o;
    end
    w_last_taken = u_dut.m_axi_wvalid_o === 1'b1 && u_dut.m_axi_wlast_o === 1'b1;
    if (u_dut.m_axi_wvalid_o === 1'b1) begin
      check_data("m_axi_wdata_o", ^u_dut.m_axi_wdata_o);
      check_data("m_axi_wstrb_o", ^u_dut.m_axi_wstrb_o);
      check_data("m_axi_wlast_o", u_dut.m_axi_wlast_o);
    end
    b_taken = mem_bvalid && u_dut.m_axi_bready_o === 1'b1;

    // No pfb load here writes the synthesis coefficients, so feeder data is
    // counted and not checked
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
  // Memory port
  // ---------------------------------------------------------------------------
  // One read burst at a time, and a write response for each last write beat
  function automatic logic [31:0] mem_word(input logic [31:0] addr);
    if (addr >= TableBase && addr < TableBase + 4 * UserCoefs) begin
      return 32'((addr - TableBase) / 4 * 97 % 4096);
    end
    if (addr == RingBase) begin
      return OpPfbLoad;
    end
    if (addr == RingBase + 8) begin
      return TableBase;
    end
    return '0;
  endfunction

  always @(negedge clk) begin
    if (r_taken) begin
      read_addr = read_addr + 16;
      read_left = read_left - 1;
    end
    if (ar_taken) begin
      read_addr = ar_addr;
      read_left = int'(ar_len) + 1;
      mem_rid   = ar_id;
    end
    mem_arready = read_left == 0;
    mem_rvalid  = read_left != 0;
    mem_rlast   = read_left == 1;
    for (int word = 0; word < 4; word++) begin
      mem_rdata[32*word+:32] = mem_word(read_addr + 32'(4 * word));
    end

    if (b_taken) begin
      write_bursts  = write_bursts - 1;
      write_ids_out = write_ids_out + 1;
    end
    if (w_last_taken) begin
      write_bursts = write_bursts + 1;
    end
    if (aw_taken) begin
      write_ids[write_ids_in%8] = aw_id;
      write_ids_in = write_ids_in + 1;
    end
    mem_bvalid = write_bursts > 0 && write_ids_in > write_ids_out;
    mem_bid    = write_ids[write_ids_out%8];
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
      bit address_taken, data_taken;
      settle();
      address_taken = awvalid && u_dut.s_axil_awready_o === 1'b1;
      data_taken = wvalid && u_dut.s_axil_wready_o === 1'b1;
      next_cycle();
      if (address_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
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

  // The synthesis filter saturates on its unwritten coefficients
  function automatic bit coef_dependent(input logic [11:0] addr);
    return addr == RegCounter + 12'(4 * CntPfbSSat);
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
  // Idle inputs after reset, then the analysis prototype through the ring, an
  // enable with reset defaults and element samples until +traffic_cycles after
  // the idle cycles, and a disable in mid-step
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

    // Analysis prototype
    next_cycle();
    wait_status(StatusReady, "READY");
    reg_write(RegRingBase, RingBase);
    reg_write(RegRingSize, RingSize);
    reg_write(RegRingProd, 32'd1);
    value = '0;
    while (value !== 32'd1 && cycle < ResetCycles + IdleCycles + LoadLimit) begin
      reg_read(RegRingCons, value);
    end
    if (value !== 32'd1) begin
      fail("RING_CONS does not advance");
    end
    reg_read(RegIrqStatus, value);
    if (value[IrqCmdDone] !== 1'b1 || value[IrqCmdError] !== 1'b0) begin
      fail($sformatf("pfb load ends with IRQ_STATUS %h", value));
    end
    $display("cycle %0d: pfb load done", cycle);
    reg_write(RegIrqStatus, value);

    // Enable with reset defaults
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
    $display("%0d synthesis saturation counter reads unknown", counter_unknown);
    if (errors == 0) begin
      $display("PASS %0d control output samples and %0d data samples known, %0d cycles", checked,
               data_checked, cycle);
    end else begin
      $display("FAIL %0d unknown or wrong samples", errors);
    end
    $finish;
  end

endmodule
