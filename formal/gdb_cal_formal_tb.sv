// -----------------------------------------------------------------------------
// gdb_cal_formal_tb.sv : random adoptions around strobes for the harness
// -----------------------------------------------------------------------------

module gdb_cal_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Cycles = 400_000;
  localparam int unsigned FdlyDelay = 40;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        enabled;
  logic                                        preset_arm;
  logic        [   FrameW-1:0]                 preset_frame;
  logic        [  NumElem-1:0]                 lane_en;
  gdb_cplx16_t [  NumElem-1:0]                 gain;
  logic        [  NumElem-1:0][    DelayW-1:0] delay;
  logic                                        adopt;
  logic                                        next;
  logic        [   FrameW-1:0]                 cal_frame;
  logic        [  NumElem-1:0]                 elem_tvalid;
  logic        [  NumElem-1:0][ElemTdataW-1:0] elem_tdata;
  logic        [  NumElem-1:0]                 elem_tuser;
  logic        [FdlyDelay-1:0]                 fdly_valid_q;
  logic        [FdlyDelay-1:0]                 fdly_cal_q;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdb_cal_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enabled_i     (enabled),
      .preset_arm_i  (preset_arm),
      .preset_frame_i(preset_frame),
      .lane_en_i     (lane_en),
      .gain_i        (gain),
      .delay_i       (delay),
      .adopt_i       (adopt),
      .next_i        (next),
      .cal_frame_i   (cal_frame),
      .elem_tvalid_i (elem_tvalid),
      .elem_tdata_i  (elem_tdata),
      .elem_tuser_i  (elem_tuser),
      .fdly_valid_i  (fdly_valid_q[FdlyDelay-1]),
      .fdly_cal_i    (fdly_cal_q[FdlyDelay-1])
  );

  // ---------------------------------------------------------------------------
  // Fine delay output: the ingress vectors after a fixed delay
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdly_valid_q <= '0;
      fdly_cal_q   <= '0;
    end else if (!enabled) begin
      fdly_valid_q <= '0;
    end else begin
      fdly_valid_q <= {fdly_valid_q[FdlyDelay-2:0], u_harness.vec_valid};
      fdly_cal_q   <= {fdly_cal_q[FdlyDelay-2:0], u_harness.vec.tag.cal};
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome counts
  // ---------------------------------------------------------------------------
  int unsigned at_once = 0;
  int unsigned at_start = 0;
  int unsigned late_write = 0;
  int unsigned late_start = 0;
  int unsigned preset_cancel = 0;
  int unsigned disable_cancel = 0;
  int unsigned busy = 0;
  int unsigned starts = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.write_at_once) at_once++;
      if (u_harness.start_adopt) at_start++;
      if (u_harness.write_late) late_write++;
      if (u_harness.start_late) late_start++;
      if (u_harness.start_cancel) preset_cancel++;
      if (u_harness.disable_cancel) disable_cancel++;
      if (u_harness.write_refused) busy++;
      if (u_harness.frame_start) starts++;
    end
  end

  // ---------------------------------------------------------------------------
  // Element samples every ten cycles, with strobes on every lane or on some
  // ---------------------------------------------------------------------------
  int unsigned sample_gap = 0;
  int unsigned strobe_in = 40;

  always @(negedge clk) begin
    elem_tvalid = '0;
    elem_tuser  = '0;
    if (sample_gap == CyclesPerSample - 1) begin
      sample_gap  = 0;
      elem_tvalid = '1;
      for (int unsigned e = 0; e < NumElem; e++) elem_tdata[e] = $urandom;
      if (strobe_in == 0) begin
        elem_tuser = ($urandom_range(0, 9) == 0) ? NumElem'($urandom) : '1;
        strobe_in  = $urandom_range(8, 60);
      end else begin
        strobe_in--;
      end
    end else begin
      sample_gap++;
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes, at most one in two cycles
  // ---------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    enabled      = 1'b0;
    preset_arm   = 1'b0;
    preset_frame = '0;
    lane_en      = '1;
    adopt        = 1'b0;
    next         = 1'b0;
    cal_frame    = '0;
    elem_tdata   = '0;
    for (int unsigned e = 0; e < NumElem; e++) begin
      gain[e]  = '{q: '0, i: IngW'(16'h4000)};
      delay[e] = '0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle += 2) begin
      @(negedge clk);
      adopt = 1'b0;
      if (u_harness.preset_done) preset_arm = 1'b0;
      case ($urandom_range(
          0, 999
      ))
        0, 1, 2, 3, 4, 5, 6, 7, 8, 9: begin
          adopt     = 1'b1;
          next      = ($urandom_range(0, 2) == 0);
          cal_frame = u_harness.frame_count + FrameW'($urandom_range(0, 4)) - FrameW'(1);
          if ($urandom_range(0, 15) == 0) cal_frame = $urandom;
        end
        10, 11, 12, 13: if (!enabled || $urandom_range(0, 7) == 0) enabled = !enabled;
        14: begin
          preset_arm   = 1'b1;
          preset_frame = ($urandom_range(0, 1) == 0) ? $urandom : u_harness.frame_count;
        end
        15: gain[$urandom_range(0, NumElem-1)] = $urandom;
        16: delay[$urandom_range(0, NumElem-1)] = DelayW'($urandom_range(0, MaxDelay));
        17: if ($urandom_range(0, 7) == 0) lane_en = NumElem'($urandom);
        18: lane_en = '1;
        19: begin
          if ($urandom_range(0, 49) == 0) begin
            rst_n = 1'b0;
            @(negedge clk);
            rst_n = 1'b1;
          end
        end
        default: ;
      endcase
      @(negedge clk);
      adopt = 1'b0;
      if (u_harness.preset_done) preset_arm = 1'b0;
    end

    if (at_once == 0 || at_start == 0 || late_write == 0 || late_start == 0 ||
        preset_cancel == 0 || disable_cancel == 0 || busy == 0) begin
      $fatal(1, "gdb_cal_formal_tb: outcomes not all reached");
    end
    $display("gdb_cal_formal_tb: %0d frame starts, %0d adopted at once, %0d at a start", starts,
             at_once, at_start);
    $display("gdb_cal_formal_tb: %0d late writes, %0d late at a start", late_write, late_start);
    $display("gdb_cal_formal_tb: %0d cancelled by preset, %0d by disable, %0d busy refusals",
             preset_cancel, disable_cancel, busy);
    $finish;
  end

endmodule
