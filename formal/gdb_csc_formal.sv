// -----------------------------------------------------------------------------
// gdb_csc_formal.sv : formal checker harness for gdb_csc step integrity
// -----------------------------------------------------------------------------

module gdb_csc_formal
  import gdb_pkg::*;
#(
    // Cycles a local beat may wait at the FIFO head, 0 to leave unchecked
    parameter int unsigned WaitBound = 0
) (
    input logic                       clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdb_cfg_t                   cfg_i,
    input logic                       local_valid_i,
    input gdb_beat_t                  local_i,
    input logic                       casc_in_tvalid_i,
    input logic      [CascTdataW-1:0] casc_in_tdata_i,
    input logic      [CascTuserW-1:0] casc_in_tuser_i,
    input logic                       casc_in_tlast_i,
    input logic                       casc_out_tready_i
);

  logic                           casc_in_tready;
  logic                           casc_out_tvalid;
  logic          [CascTdataW-1:0] casc_out_tdata;
  logic          [CascTuserW-1:0] casc_out_tuser;
  logic                           casc_out_tlast;
  logic                           sw_valid;
  gdb_beat_t                      sw_beat;
  gdb_csc_evt_t                   evt;
  gdb_announce_t                  announce;

  gdb_csc u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .local_valid_i    (local_valid_i),
      .local_i          (local_i),
      .casc_in_tvalid_i (casc_in_tvalid_i),
      .casc_in_tready_o (casc_in_tready),
      .casc_in_tdata_i  (casc_in_tdata_i),
      .casc_in_tuser_i  (casc_in_tuser_i),
      .casc_in_tlast_i  (casc_in_tlast_i),
      .casc_out_tvalid_o(casc_out_tvalid),
      .casc_out_tready_i(casc_out_tready_i),
      .casc_out_tdata_o (casc_out_tdata),
      .casc_out_tuser_o (casc_out_tuser),
      .casc_out_tlast_o (casc_out_tlast),
      .sw_valid_o       (sw_valid),
      .sw_o             (sw_beat),
      .evt_o            (evt),
      .announce_o       (announce)
  );

  // ---------------------------------------------------------------------------
  // Environment: static configuration, enable free
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic     started_q = 1'b0;
  gdb_cfg_t cfg_q;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
  end
  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (cfg_i.role == cfg_q.role);
      assume (cfg_i.position == cfg_q.position);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Beats leaving the tile
  // ---------------------------------------------------------------------------
  logic                       enable;
  logic                       tail;
  logic                       out_fire;
  gdb_ctag_t                  out_tag;
  logic      [     BeatW-1:0] expect_beat_q;
  logic      [CascFrameW-1:0] step_frame_q;
  logic      [     StepW-1:0] step_step_q;
  logic                       hold_q;
  logic      [CascTuserW-1:0] held_tuser_q;
  logic      [CascTdataW-1:0] held_tdata_q;

  assign enable   = cfg_i.enable;
  assign tail     = cfg_i.role == RoleTail;
  assign out_fire = tail ? sw_valid : (casc_out_tvalid && casc_out_tready_i);
  assign out_tag  = tail ? sw_beat.tag : gdb_ctag_t'(casc_out_tuser);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_beat_q <= '0;
      step_frame_q  <= '0;
      step_step_q   <= '0;
      hold_q        <= 1'b0;
      held_tuser_q  <= '0;
      held_tdata_q  <= '0;
    end else begin
      if (!enable) begin
        expect_beat_q <= '0;
      end else if (out_fire) begin
        expect_beat_q <= (out_tag.beat == BeatW'(NumBeats - 1)) ? '0 : out_tag.beat + 1'b1;
        if (out_tag.beat == '0) begin
          step_frame_q <= out_tag.frame;
          step_step_q  <= out_tag.step;
        end
      end
      hold_q       <= enable && casc_out_tvalid && !casc_out_tready_i;
      held_tuser_q <= casc_out_tuser;
      held_tdata_q <= casc_out_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  // The progress run checks its bound only, so these stay out of its cone
  if (WaitBound == 0) begin : g_integrity
    OutBeatInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(enable && out_fire) || out_tag.beat == expect_beat_q);

    OutStepConstant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(enable && out_fire && out_tag.beat != '0) ||
        (out_tag.frame == step_frame_q && out_tag.step == step_step_q));

    OutHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(hold_q && enable) || (casc_out_tvalid && casc_out_tuser == held_tuser_q &&
        casc_out_tdata == held_tdata_q));

    OneOutputPort :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(sw_valid && casc_out_tvalid));
  end

  // ---------------------------------------------------------------------------
  // Progress of the local FIFO head with the downstream ready
  // ---------------------------------------------------------------------------
  logic [7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!enable || !u_dut.loc_valid || u_dut.loc_pop) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  if (WaitBound != 0) begin : g_progress
    LocalHeadLeaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < 8'(WaitBound));

`ifdef FORMAL
    // Local source: whole steps, beats in order
    logic                  src_seen_q;
    logic                  src_open_q;
    logic [     BeatW-1:0] src_beat_q;
    logic [CascFrameW-1:0] src_frame_q;
    logic [     StepW-1:0] src_step_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        src_seen_q  <= 1'b0;
        src_open_q  <= 1'b0;
        src_beat_q  <= '0;
        src_frame_q <= '0;
        src_step_q  <= '0;
      end else if (local_valid_i) begin
        src_seen_q  <= 1'b1;
        src_open_q  <= local_i.tag.beat != BeatW'(NumBeats - 1);
        src_beat_q  <= local_i.tag.beat + 1'b1;
        src_frame_q <= local_i.tag.frame;
        src_step_q  <= local_i.tag.step;
      end
    end

    // The beamformer delivers whole steps of beats 0 to 1,151 in order, with
    // gaps allowed between any two beats. The first beat after reset may be
    // any beat of a step. The upstream block is cut at its outputs and left
    // free, and the downstream is always ready.
    always_comb begin
      assume (casc_out_tready_i);
      assume (!casc_in_tvalid_i);
      assume (local_i.map == '0 && local_i.data == '0);
      assume (local_i.tag.beat < BeatW'(NumBeats));
      if (local_valid_i && src_open_q) begin
        assume (local_i.tag.beat == src_beat_q);
        assume (local_i.tag.frame == src_frame_q && local_i.tag.step == src_step_q);
      end
      if (local_valid_i && src_seen_q && !src_open_q) begin
        assume (local_i.tag.beat == '0);
      end
    end
`else
    LocalHeadLeavesSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && casc_out_tready_i && u_dut.loc_valid |-> ##[0:WaitBound-1]
        (!enable || !casc_out_tready_i || u_dut.loc_pop || !u_dut.loc_valid));
`endif
  end

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  OutBeatInOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable && out_fire |-> out_tag.beat == expect_beat_q);

  OutStepConstantSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable && out_fire && out_tag.beat != '0 |->
      out_tag.frame == step_frame_q && out_tag.step == step_step_q);

  OutHeldSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable && casc_out_tvalid && !casc_out_tready_i |=> !enable ||
      (casc_out_tvalid && {casc_out_tuser, casc_out_tdata} == {held_tuser_q, held_tdata_q}));

  OneOutputPortSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_valid |-> !casc_out_tvalid);

`endif

  // Outputs outside the checks
  logic unused_outputs;
  assign unused_outputs = ^{casc_in_tready, casc_out_tlast, evt, announce, sw_beat, out_tag};

endmodule
