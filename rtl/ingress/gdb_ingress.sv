// -----------------------------------------------------------------------------
// gdb_ingress.sv : element lane alignment, tagging, delay and gain
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ingress
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Only the ingress fields of the shared configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_cfg_t                                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gdb_cal_req_t                               cal_req_i,
    input  logic         [NumElem-1:0]                 elem_tvalid_i,
    output logic         [NumElem-1:0]                 elem_tready_o,
    input  logic         [NumElem-1:0][ElemTdataW-1:0] elem_tdata_i,
    input  logic         [NumElem-1:0]                 elem_tuser_i,
    output logic                                       vec_valid_o,
    output gdb_vec_t                                   vec_o,
    output logic                                       acquired_o,
    output logic         [ FrameW-1:0]                 frame_o,
    output logic                                       preset_done_o,
    output gdb_cal_evt_t                               cal_o,
    output gdb_ing_evt_t                               evt_o
);

  localparam int unsigned LaneW = $bits(gdb_ing_lane_t);
  localparam int unsigned FifoCntW = $clog2(LaneFifoDepth + 1);
  localparam int unsigned QLsb = ElemTdataW / 2;
  localparam logic signed [ElemInW-1:0] ClipLow = -(2 ** (ElemInW - 1));
  localparam logic signed [ElemInW-1:0] ClipHigh = 2 ** (ElemInW - 1) - 1;
  localparam logic [GapW-1:0] GapMin = GapW'(CyclesPerSample - 1);
  localparam logic [DelayW-1:0] FillMax = '1;
  localparam gdb_cplx16_t GainOne = '{q: '0, i: IngW'(16'h4000)};

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  // One flop per lane drives TREADY. It is set in the first cycle out of reset
  // and never cleared, because a full lane drops the sample and counts it
  // rather than stall the element stream.
  logic [NumElem-1:0] ready_q;

  assign elem_tready_o = ready_q;

  // ---------------------------------------------------------------------------
  // Lane FIFOs
  // ---------------------------------------------------------------------------
  gdb_ing_lane_t [NumElem-1:0] lane_in;
  gdb_ing_lane_t [NumElem-1:0] head;
  logic [NumElem-1:0] lane_active;
  logic [NumElem-1:0] push_valid;
  logic [NumElem-1:0] fifo_ready;
  logic [NumElem-1:0] head_valid;
  logic [NumElem-1:0] strobe_head;
  logic [NumElem-1:0] pop;
  logic [NumElem-1:0] flush;
  logic [NumElem-1:0] overflow_lane;

  logic [NumElem-1:0][FifoCntW-1:0] fifo_count;

  for (genvar e = 0; e < NumElem; e++) begin : g_lane
    assign lane_in[e].strobe = elem_tuser_i[e];
    assign lane_in[e].x.i = $signed(elem_tdata_i[e][ElemInW-1:0]);
    assign lane_in[e].x.q = $signed(elem_tdata_i[e][QLsb+:ElemInW]);
    assign lane_active[e] = cfg_i.enable && cfg_i.lane_en[e];
    assign push_valid[e] = elem_tvalid_i[e] && ready_q[e];
    assign strobe_head[e] = head_valid[e] && head[e].strobe;
    assign overflow_lane[e] = push_valid[e] && !fifo_ready[e] && lane_active[e];

    // An overflowing lane is emptied, so it waits for its next strobe.
    assign flush[e] = !lane_active[e] || overflow_lane[e];

    gdb_fifo #(
        .Depth(LaneFifoDepth),
        .Width(LaneW)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[e]),
        .in_valid_i (push_valid[e]),
        .in_ready_o (fifo_ready[e]),
        .in_data_i  (lane_in[e]),
        .out_valid_o(head_valid[e]),
        .out_ready_i(pop[e]),
        .out_data_o (head[e]),
        .count_o    (fifo_count[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Alignment and issue
  // ---------------------------------------------------------------------------
  gdb_ing_state_e state_d, state_q;
  logic [   GapW-1:0] gap_q;
  logic [SampleW-1:0] sample_q;
  logic [  StepW-1:0] step_q;
  logic [ DelayW-1:0] fill_q;
  logic [  HistW-1:0] wptr_q;
  logic [ FrameW-1:0] frame_q;
  logic               numbered_q;

  logic               any_active;
  logic               all_valid;
  logic               all_strobe;
  logic               any_strobe;
  logic               overflow_any;
  logic               gap_ok;
  logic               frame_head;
  logic               aligned;
  logic               start_go;
  logic               run_go;
  logic               issue;
  logic               misalign;
  logic               frame_start;

  logic [SampleW-1:0] tag_sample;
  logic [  StepW-1:0] tag_step;
  logic [ DelayW-1:0] tag_fill;
  logic [ FrameW-1:0] next_frame;

  assign any_active = |lane_active;
  assign all_valid = &(head_valid | ~lane_active);
  assign all_strobe = &(strobe_head | ~lane_active);
  assign any_strobe = |(strobe_head & lane_active);
  assign overflow_any = |overflow_lane;
  assign gap_ok = (gap_q >= GapMin);
  assign frame_head = (sample_q == '0) && (step_q == '0);

  // Every enabled lane must show the strobe exactly on sample 0 of step 0
  assign aligned = frame_head ? all_strobe : !any_strobe;

  // A strobe on every lane away from the frame head restarts at once
  assign start_go = ((state_q == IngAlign) || ((state_q == IngRun) && !frame_head)) &&
      any_active && all_strobe && gap_ok && !overflow_any;
  assign run_go = (state_q == IngRun) && any_active && all_valid && gap_ok && aligned &&
      !overflow_any;
  assign misalign = (state_q == IngRun) && any_active && all_valid && gap_ok && !aligned &&
      !overflow_any;
  assign issue = start_go || run_go;

  for (genvar e = 0; e < NumElem; e++) begin : g_pop
    assign pop[e] = lane_active[e] && head_valid[e] &&
        (issue || ((state_q == IngAlign) && !head[e].strobe));
  end

  assign tag_sample  = start_go ? '0 : sample_q;
  assign tag_step    = start_go ? '0 : step_q;
  assign tag_fill    = start_go ? '0 : fill_q;
  assign frame_start = issue && (tag_sample == '0) && (tag_step == '0);
  assign next_frame  = cfg_i.preset_valid ? cfg_i.preset_frame :
                       numbered_q ? frame_q + 1'b1 : '0;

  always_comb begin
    state_d = state_q;
    case (state_q)
      IngIdle:  if (cfg_i.enable) state_d = IngAlign;
      IngAlign: if (start_go) state_d = IngRun;
      IngRun:   if ((misalign && !start_go) || overflow_any || !any_active) state_d = IngAlign;
      default:  state_d = IngIdle;
    endcase
    if (!cfg_i.enable) state_d = IngIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= IngIdle;
      gap_q      <= '1;
      sample_q   <= '0;
      step_q     <= '0;
      fill_q     <= '0;
      wptr_q     <= '0;
      frame_q    <= '0;
      numbered_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (issue) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      if (issue) begin
        sample_q <= tag_sample + 1'b1;
        step_q   <= (tag_sample == '1) ? tag_step + 1'b1 : tag_step;
        fill_q   <= (tag_fill == FillMax) ? FillMax : tag_fill + 1'b1;
        wptr_q   <= wptr_q + 1'b1;
      end
      if (frame_start) begin
        frame_q    <= next_frame;
        numbered_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Calibration adoption
  // ---------------------------------------------------------------------------
  gdb_cplx16_t  [NumElem-1:0]             gain_q;
  logic         [NumElem-1:0][DelayW-1:0] delay_q;
  logic                                   enabled_q;
  logic                                   pending_q;
  logic                                   pending_next_q;
  logic         [ FrameW-1:0]             pending_frame_q;
  gdb_cal_evt_t                           cal_q;

  logic                                   judged_enabled;
  logic                                   req_acquired;
  logic                                   req_past_run;
  logic                                   req_past_start;
  logic                                   req_late;
  logic                                   req_adopt;
  logic                                   req_accept;
  logic                                   req_cancel;
  logic                                   start_due;
  logic                                   start_cancel;
  logic                                   start_adopt;
  logic                                   start_late;
  logic                                   disable_cancel;
  logic                                   adopt;
  logic         [ FrameW-1:0]             req_ahead_run;
  logic         [ FrameW-1:0]             req_ahead_start;
  logic         [ FrameW-1:0]             pending_ahead;

  // A request is judged after a frame start in its own cycle, so that frame
  // start never sees it and a named frame equal to the new one is late. In
  // the first cycle with ENABLED low a request is still judged as enabled.
  assign judged_enabled = cfg_i.enable || enabled_q;
  assign req_acquired = (state_q == IngRun) || frame_start;
  assign req_ahead_run = cal_req_i.frame - frame_q;
  assign req_ahead_start = cal_req_i.frame - next_frame;
  assign req_past_run = req_ahead_run[FrameW-1] || (req_ahead_run == '0);
  assign req_past_start = req_ahead_start[FrameW-1] || (req_ahead_start == '0);

  assign req_late = cal_req_i.valid && judged_enabled && !cal_req_i.next && req_acquired &&
      (frame_start ? req_past_start : req_past_run);
  assign req_adopt = cal_req_i.valid && !judged_enabled;
  assign req_accept = cal_req_i.valid && cfg_i.enable && !req_late;
  assign req_cancel = cal_req_i.valid && enabled_q && !cfg_i.enable && !req_late;

  // Pending adoption at a frame start
  assign pending_ahead = pending_frame_q - next_frame;
  assign start_due = pending_next_q || (pending_ahead == '0);
  assign start_cancel = pending_q && frame_start && cfg_i.preset_valid;
  assign start_adopt = pending_q && frame_start && !cfg_i.preset_valid && start_due;
  assign start_late = pending_q && frame_start && !cfg_i.preset_valid && !start_due &&
      pending_ahead[FrameW-1];
  assign disable_cancel = pending_q && !cfg_i.enable;

  assign adopt = req_adopt || start_adopt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q          <= {NumElem{GainOne}};
      delay_q         <= '0;
      enabled_q       <= 1'b0;
      pending_q       <= 1'b0;
      pending_next_q  <= 1'b0;
      pending_frame_q <= '0;
      cal_q           <= '0;
    end else begin
      enabled_q <= cfg_i.enable;

      // Active set, from sample 0 of the frame that starts
      if (adopt) begin
        gain_q <= cfg_i.gain;
        delay_q <= cfg_i.delay;
        cal_q.set <= !cal_q.set;
      end

      if (req_accept) begin
        pending_q       <= 1'b1;
        pending_next_q  <= cal_req_i.next;
        pending_frame_q <= cal_req_i.frame;
      end else if (start_cancel || start_adopt || start_late || disable_cancel) begin
        pending_q <= 1'b0;
      end

      cal_q.accepted  <= req_accept;
      cal_q.adopted   <= adopt;
      cal_q.late      <= req_late || start_late;
      cal_q.cancelled <= req_cancel || start_cancel || disable_cancel;
    end
  end

  assign cal_o = cal_q;

  // ---------------------------------------------------------------------------
  // Issued vector
  // ---------------------------------------------------------------------------
  gdb_cplx14_t [NumElem-1:0] raw_q;
  gdb_vtag_t                 vtag_q;
  logic                      vstart_q;
  logic        [  HistW-1:0] vwptr_q;
  logic        [ DelayW-1:0] vfill_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int unsigned e = 0; e < NumElem; e++) begin
        raw_q[e] <= lane_active[e] ? head[e].x : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtag_q   <= '0;
      vstart_q <= 1'b0;
      vwptr_q  <= '0;
      vfill_q  <= '0;
    end else if (issue) begin
      vtag_q.cal    <= cal_q.set ^ adopt;
      vtag_q.frame  <= frame_start ? next_frame : frame_q;
      vtag_q.step   <= tag_step;
      vtag_q.sample <= tag_sample;
      vstart_q      <= start_go;
      vwptr_q       <= wptr_q;
      vfill_q       <= tag_fill;
    end
  end

  // ---------------------------------------------------------------------------
  // Element sequencing over the two multipliers
  // ---------------------------------------------------------------------------
  logic                 seq_valid_q;
  logic [CmulSlotW-1:0] seq_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_slot_q  <= '0;
    end else if (!cfg_i.enable) begin
      seq_valid_q <= 1'b0;
      seq_slot_q  <= '0;
    end else if (issue) begin
      seq_valid_q <= 1'b1;
      seq_slot_q  <= '0;
    end else if (seq_valid_q) begin
      seq_valid_q <= (seq_slot_q != '1);
      seq_slot_q  <= seq_slot_q + 1'b1;
    end
  end

  logic        [NumCmul-1:0]                cmul_valid;
  logic        [NumCmul-1:0][CmulSlotW-1:0] cmul_slot;
  gdb_cplx16_t [NumCmul-1:0]                cmul_data;
  logic        [NumCmul-1:0][          1:0] cmul_sat;

  for (genvar m = 0; m < NumCmul; m++) begin : g_cmul
    logic [$clog2(NumElem)-1:0] elem;
    assign elem = {1'(m), seq_slot_q};

    gdb_ingress_cmul u_cmul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (!cfg_i.enable),
        .in_valid_i (seq_valid_q),
        .in_slot_i  (seq_slot_q),
        .in_sample_i(raw_q[elem]),
        .in_delay_i (delay_q[elem]),
        .in_gain_i  (gain_q[elem]),
        .in_wptr_i  (vwptr_q),
        .in_fill_i  (vfill_q),
        .out_valid_o(cmul_valid[m]),
        .out_slot_o (cmul_slot[m]),
        .out_data_o (cmul_data[m]),
        .out_sat_o  (cmul_sat[m])
    );
  end

  // ---------------------------------------------------------------------------
  // Output vector
  // ---------------------------------------------------------------------------
  gdb_cplx16_t [NumElem-1:0] vec_data_q;
  gdb_vtag_t                 vec_tag_q;
  logic                      vec_start_q;
  logic                      vec_valid_q;

  always_ff @(posedge clk_i) begin
    if (cmul_valid[0]) begin
      for (int unsigned m = 0; m < NumCmul; m++) begin
        vec_data_q[{1'(m), cmul_slot[0]}] <= cmul_data[m];
      end
    end
  end

  // The tag is copied on the first element, well before the next issue can
  // overwrite the issued-vector registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_tag_q   <= '0;
      vec_start_q <= 1'b0;
      vec_valid_q <= 1'b0;
    end else begin
      if (cmul_valid[0] && (cmul_slot[0] == '0)) begin
        vec_tag_q   <= vtag_q;
        vec_start_q <= vstart_q;
      end
      vec_valid_q <= cfg_i.enable && cmul_valid[0] && (cmul_slot[0] == '1);
    end
  end

  assign vec_valid_o = vec_valid_q;
  assign vec_o.start = vec_start_q;
  assign vec_o.tag   = vec_tag_q;
  assign vec_o.data  = vec_data_q;

  // ---------------------------------------------------------------------------
  // Ready flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  function automatic logic is_clip(input logic signed [ElemInW-1:0] value);
    return (value == ClipLow) || (value == ClipHigh);
  endfunction

  gdb_ing_evt_t evt_q;
  logic         preset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q         <= '0;
      preset_done_q <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NumElem; e++) begin
        evt_q.clip[e] <= issue && lane_active[e] && (is_clip(head[e].x.i) || is_clip(head[e].x.q));
      end
      evt_q.gain_sat <= 3'(cmul_sat[0][0]) + 3'(cmul_sat[0][1]) + 3'(cmul_sat[1][0]) +
          3'(cmul_sat[1][1]);
      evt_q.misalign <= misalign;
      // Only a running acquisition counts overflows, and its first overflow
      // ends it, so lanes that fill while the ingress realigns do not count.
      evt_q.overflow <= (state_q == IngRun) ? overflow_lane : '0;
      preset_done_q <= frame_start && cfg_i.preset_valid;
    end
  end

  assign evt_o         = evt_q;
  assign preset_done_o = preset_done_q;
  assign acquired_o    = (state_q == IngRun);
  assign frame_o       = frame_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [GapW-1:0] out_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_gap_q <= '1;
    end else if (vec_valid_o) begin
      out_gap_q <= '0;
    end else if (out_gap_q != '1) begin
      out_gap_q <= out_gap_q + 1'b1;
    end
  end

  // Sample and step of the previous vector of this acquisition
  logic                     prev_valid_q;
  logic [StepW+SampleW-1:0] prev_pos_q;
  logic                     prev_cal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_pos_q   <= '0;
      prev_cal_q   <= 1'b0;
    end else if (state_q != IngRun) begin
      prev_valid_q <= 1'b0;
    end else if (vec_valid_o) begin
      prev_valid_q <= 1'b1;
      prev_pos_q   <= {vec_o.tag.step, vec_o.tag.sample};
      prev_cal_q   <= vec_o.tag.cal;
    end
  end

  `GDB_ASSERT(VecSpacing, vec_valid_o |-> out_gap_q >= GapMin, clk_i, rst_ni)
  `GDB_ASSERT(IssueSpacing, issue |-> gap_q >= GapMin, clk_i, rst_ni)
  `GDB_ASSERT(StartOnFrameHead,
              vec_valid_o && vec_o.start |-> vec_o.tag.sample == '0 && vec_o.tag.step == '0, clk_i,
              rst_ni)
  // verilog_format: off
  `GDB_ASSERT(VecTagInOrder,
              vec_valid_o && !vec_o.start && prev_valid_q |->
                  {vec_o.tag.step, vec_o.tag.sample} == prev_pos_q + 1'b1,
              clk_i, rst_ni)
  // verilog_format: on
  `GDB_ASSERT(FrameHeadNumbered, issue && tag_sample == '0 && tag_step == '0 |-> frame_start,
              clk_i, rst_ni)
  // verilog_format: off
  `GDB_ASSERT(SetOnlyAtFrameHead,
              vec_valid_o && !vec_o.start && prev_valid_q &&
                  {vec_o.tag.step, vec_o.tag.sample} != '0 |-> vec_o.tag.cal == prev_cal_q,
              clk_i, rst_ni)
  // verilog_format: on
  `GDB_ASSERT(DisabledLaneEmpty, (push_valid & ~fifo_ready & ~lane_active) == '0, clk_i, rst_ni)

  for (genvar e = 0; e < NumElem; e++) begin : g_lane_assert
    // verilog_format: off
    `GDB_ASSERT(FullDropsSample,
                push_valid[e] && fifo_count[e] == FifoCntW'(LaneFifoDepth) |->
                    overflow_lane[e] || !lane_active[e],
                clk_i, rst_ni)
    // verilog_format: on
    `GDB_ASSERT(FlushOnOverflow, overflow_lane[e] |-> flush[e], clk_i, rst_ni)
  end
  `GDB_ASSERT(PopOnlyValid, (pop & ~head_valid) == '0, clk_i, rst_ni)
  `GDB_ASSERT(IssueNeedsAll, issue |-> all_valid && any_active, clk_i, rst_ni)
  `GDB_ASSERT(CmulLockstep, cmul_valid[0] == cmul_valid[1], clk_i, rst_ni)
  `GDB_ASSERT(SlotsMatch, cmul_valid[0] |-> cmul_slot[0] == cmul_slot[1], clk_i, rst_ni)
  `GDB_ASSERT(ReadyAfterFirstCycle, $past(rst_ni) |-> elem_tready_o == '1, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(VecValidKnown, vec_valid_o, clk_i, rst_ni)

  // Calibration adoption
  `GDB_ASSERT(OneCalOutcome, $onehot0({cal_q.accepted, cal_q.adopted, cal_q.late, cal_q.cancelled}),
              clk_i, rst_ni)
  `GDB_ASSERT(SetTogglesOnAdopt, cal_o.set != $past(cal_o.set) |-> cal_o.adopted, clk_i, rst_ni)
  `GDB_ASSERT(AdoptOnlyAtFrameStart, adopt |-> frame_start || !judged_enabled, clk_i, rst_ni)
  `GDB_ASSERT(PendingOnlyEnabled, pending_q |-> enabled_q, clk_i, rst_ni)
  `GDB_ASSERT(NoRequestWhilePending, cal_req_i.valid |-> !pending_q, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(CalKnown, cal_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

endmodule
