// -----------------------------------------------------------------------------
// tb_gdb_cmd_cal.sv : CAL_STATUS against the ingress adoption timing
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_cmd_cal;
  import gdb_pkg::*;

  localparam int unsigned WatchdogCycles = 20_000;
  localparam logic [7:0] CodeOk = 8'h01;
  localparam logic [7:0] CodePending = 8'h00;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  gdb_cfg_t                                   cfg;
  logic         [NumElem-1:0]                 tvalid;
  logic         [NumElem-1:0]                 tready;
  logic         [NumElem-1:0][ElemTdataW-1:0] tdata;
  logic         [NumElem-1:0]                 tuser;
  logic                                       vec_valid;
  gdb_vec_t                                   vec;
  logic                                       acquired;
  logic         [ FrameW-1:0]                 frame;
  logic                                       preset_done;
  gdb_ing_evt_t                               ing_evt;
  gdb_cal_req_t                               cal_req;
  gdb_cal_evt_t                               cal_evt;
  logic                                       adopt;
  logic                                       next;
  logic         [ FrameW-1:0]                 cal_frame;
  logic         [       10:0]                 status;
  logic                                       done;
  logic                                       error;
  longint                                     cycle = 0;
  int                                         errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  gdb_ingress u_ingress (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .cal_req_i    (cal_req),
      .elem_tvalid_i(tvalid),
      .elem_tready_o(tready),
      .elem_tdata_i (tdata),
      .elem_tuser_i (tuser),
      .vec_valid_o  (vec_valid),
      .vec_o        (vec),
      .acquired_o   (acquired),
      .frame_o      (frame),
      .preset_done_o(preset_done),
      .cal_o        (cal_evt),
      .evt_o        (ing_evt)
  );

  // gdb_cmd drives the ingress enable and the adoption with the same ENABLED
  gdb_cmd_cal u_cal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enabled_i   (cfg.enable),
      .adopt_i     (adopt),
      .next_i      (next),
      .frame_i     (cal_frame),
      .req_o       (cal_req),
      .evt_i       (cal_evt),
      .fdly_valid_i(1'b0),
      .fdly_cal_i  (1'b0),
      .status_o    (status),
      .done_o      (done),
      .error_o     (error)
  );

  `include "gdb_tb_watchdog.svh"

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("ERROR: cycle %0d: %s", cycle, what);
      errors++;
    end
  endtask

  // Ingress side: vectors of frame 0 on the adopted set, no other event
  int vectors = 0;

  always @(negedge clk) begin
    if (rst_n && cycle > 8) begin
      check(tready == '1, "TREADY low");
      check(!preset_done && !ing_evt.misalign && ing_evt.overflow == '0, "ingress event");
      if (vec_valid) begin
        vectors++;
        check(vec.tag.frame == '0 && !vec.tag.cal && frame == '0, "vector tag");
      end
    end
  end

  // CAL_STATUS as read through the register
  task automatic status_expect(input logic [7:0] code, input bit pending, input bit set,
                               input bit in_flight, input string what);
    check(status == {in_flight, set, pending, code}, $sformatf(
          "%s: CAL_STATUS %03h, expected %03h", what, status, {in_flight, set, pending, code}));
  endtask

  // One CAL_ADOPT write, held for one cycle from a negative edge
  task automatic write_adopt(input bit next_set, input logic [FrameW-1:0] target);
    adopt     = 1'b1;
    next      = next_set;
    cal_frame = target;
    #1;
  endtask

  // One sample on lane 0, with the frame strobe when strobe is set
  task automatic lane_sample(input bit strobe);
    tvalid[0] = 1'b1;
    tuser[0]  = strobe;
    tdata[0]  = '0;
    @(negedge clk);
    tvalid[0] = 1'b0;
    tuser[0]  = 1'b0;
    repeat (CyclesPerSample - 1) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cfg = '0;
    cfg.lane_en = NumElem'(1);
    for (int e = 0; e < NumElem; e++) cfg.gain[e] = '{q: '0, i: IngW'(16'h4000)};
    tvalid = '0;
    tuser = '0;
    tdata = '0;
    adopt = 1'b0;
    next = 1'b0;
    cal_frame = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    status_expect(CodePending, 1'b0, 1'b0, 1'b0, "after reset");

    // Written while ENABLED is clear, ENABLED rising in the next cycle: the
    // adoption is at once, so IN_FLIGHT stays clear
    write_adopt(1'b0, 32'd5);
    check(cal_req.valid && !error, "write while disabled refused");
    @(negedge clk);
    adopt = 1'b0;
    cfg.enable = 1'b1;
    #1;
    check(done && !error, "adoption while disabled: CAL_DONE expected");
    @(negedge clk);
    status_expect(CodeOk, 1'b0, 1'b1, 1'b0, "adopted at once, ENABLED set a cycle later");

    // ENABLED is set and nothing is pending or in flight, so NEXT is pending
    write_adopt(1'b1, '0);
    check(cal_req.valid && !error, "NEXT while enabled refused");
    @(negedge clk);
    adopt = 1'b0;
    @(negedge clk);
    status_expect(CodePending, 1'b1, 1'b1, 1'b0, "NEXT while enabled");

    // The acquisition's frame start adopts it while ENABLED is set, which sets
    // IN_FLIGHT until gdb_fdly emits the new set
    lane_sample(1'b0);
    lane_sample(1'b1);
    repeat (4) lane_sample(1'b0);
    repeat (CyclesPerSample) @(negedge clk);
    check(acquired && vectors == 5, $sformatf("acquired %0b, %0d vectors", acquired, vectors));
    status_expect(CodeOk, 1'b0, 1'b0, 1'b1, "adopted at the acquisition's frame start");

    // Clearing ENABLED clears IN_FLIGHT
    cfg.enable = 1'b0;
    repeat (2) @(negedge clk);
    status_expect(CodeOk, 1'b0, 1'b0, 1'b0, "after the disable");

    // A NEXT adoption pending when ENABLED clears is cancelled, so a write in
    // the next cycle finds ENABLED clear and nothing pending: adopted at once
    cfg.enable = 1'b1;
    repeat (2) @(negedge clk);
    write_adopt(1'b1, '0);
    @(negedge clk);
    adopt = 1'b0;
    repeat (2) @(negedge clk);
    status_expect(CodePending, 1'b1, 1'b0, 1'b0, "NEXT before the disable");
    cfg.enable = 1'b0;
    @(negedge clk);
    write_adopt(1'b0, 32'd7);
    check(cal_req.valid, "write a cycle after the disable refused");
    @(negedge clk);
    adopt = 1'b0;
    #1;
    check(done, "write a cycle after the disable: CAL_DONE expected");
    @(negedge clk);
    status_expect(CodeOk, 1'b0, 1'b1, 1'b0, "adopted at once after the cancel");

    if (errors != 0) $fatal(1, "tb_gdb_cmd_cal: FAIL with %0d errors", errors);
    $display("PASS tb_gdb_cmd_cal");
    $finish;
  end

endmodule
