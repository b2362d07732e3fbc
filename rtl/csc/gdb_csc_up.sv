// -----------------------------------------------------------------------------
// gdb_csc_up.sv : upstream tag check and skew FIFO
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_csc_up
  import gdb_pkg::*;
  import gdb_csc_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_i,
    input  logic                           tvalid_i,
    output logic                           tready_o,
    input  logic          [CascTdataW-1:0] tdata_i,
    input  logic          [CascTuserW-1:0] tuser_i,
    input  logic                           tlast_i,
    output logic                           head_valid_o,
    output gdb_csc_up_t                    head_o,
    input  logic                           head_pop_i,
    output gdb_csc_step_t                  discard_o,
    output gdb_csc_step_t                  discard_second_o,
    output logic                           empty_o,
    output logic                           tag_err_o,
    output logic                           beat_err_o,
    output logic                           skew_ovf_o
);

  localparam int unsigned CountW = $clog2(CscFifoDepth + 1);

  typedef gdb_cplx24_t [NumPipes-1:0] beat_data_t;

  gdb_ctag_t tag;
  logic take;
  logic first, last_beat;

  assign tready_o  = run_i;
  assign take      = run_i && tvalid_i;
  assign tag       = gdb_ctag_t'(tuser_i);
  assign first     = (tag.beat == '0);
  assign last_beat = (tag.beat == BeatW'(NumBeats - 1));

  // ---------------------------------------------------------------------------
  // Step tracking
  // ---------------------------------------------------------------------------
  logic open_d, open_q;
  logic [CascFrameW-1:0] frame_d, frame_q;
  logic [StepW-1:0] step_d, step_q;
  logic [BeatW-1:0] next_d, next_q;
  gdb_csc_step_t discard_d, discard_q;
  logic second_d, second_q;
  logic pend_d, pend_q;
  logic good;
  logic fifo_ready;
  logic push;
  logic beat_err;
  logic beat_err_two;
  logic err_pend_d, err_pend_q;

  always_comb begin
    open_d       = open_q;
    frame_d      = frame_q;
    step_d       = step_q;
    next_d       = next_q;
    discard_d    = discard_q;
    second_d     = second_q;
    pend_d       = pend_q && !take;
    good         = 1'b0;
    tag_err_o    = 1'b0;
    beat_err     = 1'b0;
    beat_err_two = 1'b0;
    skew_ovf_o   = 1'b0;
    if (!run_i) begin
      open_d          = 1'b0;
      discard_d.valid = 1'b0;
      second_d        = 1'b0;
      pend_d          = 1'b0;
    end else if (take) begin
      if (first) begin
        // Step boundary: an open step that is still short lost beats
        beat_err        = open_q && !discard_q.valid;
        open_d          = 1'b1;
        frame_d         = tag.frame;
        step_d          = tag.step;
        next_d          = BeatW'(1);
        discard_d.valid = 1'b0;
        second_d        = 1'b0;
        good            = 1'b1;
        if (tlast_i) begin
          // The short step and this step both count
          beat_err_two    = beat_err;
          beat_err        = 1'b1;
          good            = 1'b0;
          discard_d.valid = 1'b1;
          discard_d.frame = tag.frame;
          discard_d.step  = tag.step;
        end
      end else if (discard_q.valid) begin
        // Beat 2 with the tag of beat 1 marks beat 0 as the bad beat
        if (pend_q && tag.frame == frame_q && tag.step == step_q && tag.beat == next_q) begin
          second_d = 1'b1;
        end
        if (last_beat || tlast_i) open_d = 1'b0;
      end else if (!open_q) begin
        // Extra beat after the end of a step, or the rest of a step met
        // after an enable. Its own tag names the step to discard, because
        // the last step opened can be one from before the disable.
        beat_err        = 1'b1;
        discard_d.valid = 1'b1;
        discard_d.frame = tag.frame;
        discard_d.step  = tag.step;
      end else if (tag.frame != frame_q || tag.step != step_q) begin
        // Either the open step or this beat carries the wrong tag
        tag_err_o       = 1'b1;
        discard_d.valid = 1'b1;
        discard_d.frame = frame_q;
        discard_d.step  = step_q;
        if (last_beat || tlast_i) open_d = 1'b0;

        // Keep the tag of beat 1 for beat 2 to confirm
        if (next_q == BeatW'(1) && tag.beat == next_q) begin
          pend_d  = 1'b1;
          frame_d = tag.frame;
          step_d  = tag.step;
          next_d  = BeatW'(2);
        end
      end else if (tag.beat != next_q || tlast_i != last_beat) begin
        beat_err        = 1'b1;
        discard_d.valid = 1'b1;
        discard_d.frame = frame_q;
        discard_d.step  = step_q;
        if (last_beat || tlast_i) open_d = 1'b0;
      end else begin
        good   = 1'b1;
        next_d = next_q + 1'b1;
        if (last_beat) open_d = 1'b0;
      end

      // A good beat that finds the FIFO full is lost with the rest of its step
      if (good && !fifo_ready) begin
        good            = 1'b0;
        skew_ovf_o      = 1'b1;
        discard_d.valid = 1'b1;
        discard_d.frame = tag.frame;
        discard_d.step  = tag.step;
        if (last_beat) open_d = 1'b0;
      end
    end
  end

  assign push = good;

  // Second beat error of a cycle, counted one cycle later
  assign beat_err_o = beat_err || err_pend_q;
  assign err_pend_d = beat_err_two || (beat_err && err_pend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      err_pend_q <= 1'b0;
      discard_q  <= '0;
      second_q   <= 1'b0;
      pend_q     <= 1'b0;
      frame_q    <= '0;
      step_q     <= '0;
      next_q     <= '0;
    end else begin
      open_q     <= open_d;
      err_pend_q <= err_pend_d;
      discard_q  <= discard_d;
      second_q   <= second_d;
      pend_q     <= pend_d;
      frame_q    <= frame_d;
      step_q     <= step_d;
      next_q     <= next_d;
    end
  end

  assign discard_o              = discard_q;
  assign discard_second_o.valid = second_q;
  assign discard_second_o.frame = frame_q;
  assign discard_second_o.step  = step_q;

  // ---------------------------------------------------------------------------
  // Skew FIFO
  // ---------------------------------------------------------------------------
  gdb_csc_up_t entry;
  logic [CountW-1:0] count;

  assign entry.tag  = tag;
  assign entry.data = beat_data_t'(tdata_i);

  gdb_fifo #(
      .Depth(CscFifoDepth),
      .Width($bits(gdb_csc_up_t))
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!run_i),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (entry),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .out_data_o (head_o),
      .count_o    (count)
  );

  // Also counts the beats on their way from the RAM to the head
  assign empty_o = (count == '0);

  `GDB_ASSERT(NoOverflowPush, push |-> fifo_ready, clk_i, rst_ni)
  `GDB_ASSERT(PopOnlyValid, head_pop_i |-> head_valid_o, clk_i, rst_ni)
  `GDB_ASSERT(CountBound, count <= CountW'(CscFifoDepth), clk_i, rst_ni)
  `GDB_ASSERT(BeatErrNotLost, !(beat_err_two && err_pend_q), clk_i, rst_ni)
  `GDB_ASSERT(SecondWithDiscard, second_q |-> discard_q.valid, clk_i, rst_ni)
  `GDB_ASSERT(EmptyNoHead, empty_o |-> !head_valid_o, clk_i, rst_ni)

endmodule
