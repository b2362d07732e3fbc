// -----------------------------------------------------------------------------
// gdb_axil_drv.sv : AXI4-Lite manager driver for testbenches
// -----------------------------------------------------------------------------
//
// Tasks write, read, write_check and read_check issue one access each and
// return or check the response. Signals change on the falling clock edge, so
// the driver works against any design clocked on the rising edge. Concurrent
// callers are served one at a time. aw_w_gap delays W after AW by that many
// cycles (a negative value sends W first) to exercise independent channels.
// Mismatches are reported with $error and counted in errors.

module gdb_axil_drv #(
    parameter int unsigned AddrW = 12,
    parameter int unsigned DataW = 32
) (
    input  logic               clk_i,
    output logic               awvalid_o,
    input  logic               awready_i,
    output logic [  AddrW-1:0] awaddr_o,
    output logic               wvalid_o,
    input  logic               wready_i,
    output logic [  DataW-1:0] wdata_o,
    output logic [DataW/8-1:0] wstrb_o,
    input  logic               bvalid_i,
    output logic               bready_o,
    input  logic [        1:0] bresp_i,
    output logic               arvalid_o,
    input  logic               arready_i,
    output logic [  AddrW-1:0] araddr_o,
    input  logic               rvalid_i,
    output logic               rready_o,
    input  logic [  DataW-1:0] rdata_i,
    input  logic [        1:0] rresp_i
);

  localparam logic [1:0] Okay = 2'b00;

  int unsigned errors = 0;
  int          aw_w_gap = 0;
  bit          wr_busy = 1'b0;
  bit          rd_busy = 1'b0;

  initial begin
    awvalid_o = 1'b0;
    awaddr_o  = '0;
    wvalid_o  = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 1'b0;
    arvalid_o = 1'b0;
    araddr_o  = '0;
    rready_o  = 1'b0;
  end

  // Start at the next falling edge, or at once when called on one
  task automatic to_negedge();
    if (clk_i !== 1'b0) @(negedge clk_i);
    #1;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       output logic [1:0] resp, input logic [DataW/8-1:0] strb = '1);
    int aw_wait, w_wait;
    bit aw_done, w_done;
    while (wr_busy) @(negedge clk_i);
    wr_busy = 1'b1;
    to_negedge();
    aw_wait  = (aw_w_gap < 0) ? -aw_w_gap : 0;
    w_wait   = (aw_w_gap > 0) ? aw_w_gap : 0;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    awaddr_o = addr;
    wdata_o  = data;
    wstrb_o  = strb;

    // Readies are sampled after the falling edge: a valid and ready seen
    // there complete at the next rising edge
    while (!(aw_done && w_done)) begin
      awvalid_o = !aw_done && aw_wait == 0;
      wvalid_o  = !w_done && w_wait == 0;
      #1;
      if (awvalid_o && awready_i) aw_done = 1'b1;
      if (wvalid_o && wready_i) w_done = 1'b1;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      @(negedge clk_i);
      #1;
    end
    awvalid_o = 1'b0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b1;
    #1;
    while (!bvalid_i) begin
      @(negedge clk_i);
      #2;
    end
    resp = bresp_i;
    @(negedge clk_i);
    bready_o = 1'b0;
    wr_busy  = 1'b0;
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    while (rd_busy) @(negedge clk_i);
    rd_busy = 1'b1;
    to_negedge();
    araddr_o  = addr;
    arvalid_o = 1'b1;
    #1;
    while (!arready_i) begin
      @(negedge clk_i);
      #2;
    end
    @(negedge clk_i);
    arvalid_o = 1'b0;
    rready_o  = 1'b1;
    #1;
    while (!rvalid_i) begin
      @(negedge clk_i);
      #1;
    end
    data = rdata_i;
    resp = rresp_i;
    @(negedge clk_i);
    rready_o = 1'b0;
    rd_busy  = 1'b0;
  endtask

  task automatic write_check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                             input logic [1:0] exp_resp = Okay,
                             input logic [DataW/8-1:0] strb = '1);
    logic [1:0] resp;
    write(addr, data, resp, strb);
    if (resp !== exp_resp) begin
      errors++;
      $error("%m: write %h <= %h answered %0d, expected %0d", addr, data, resp, exp_resp);
    end
  endtask

  task automatic read_check(input logic [AddrW-1:0] addr, input logic [DataW-1:0] exp_data,
                            input logic [DataW-1:0] mask = '1, input logic [1:0] exp_resp = Okay);
    logic [DataW-1:0] data;
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== exp_resp || ((data ^ exp_data) & mask) != '0) begin
      errors++;
      $error("%m: read %h gave %h resp %0d, expected %h resp %0d", addr, data, resp, exp_data,
             exp_resp);
    end
  endtask

  // Read returning the data only, for polling
  task automatic peek(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
  endtask

endmodule
