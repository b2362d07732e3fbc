// -----------------------------------------------------------------------------
// gdb_bank_formal_tb.sv : random commits around frame ends for the bank harness
// -----------------------------------------------------------------------------

module gdb_bank_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Frames = 8;
  localparam int unsigned StepsShown = 10;
  localparam logic [StepW-1:0] FirstLateStep = StepW'(StepsPerFrame - 6);

  logic                                  clk;
  logic                                  rst_n;
  logic                                  desc_valid;
  logic          [            6:0][31:0] desc;
  logic                                  enable;
  logic                                  preset_done;
  logic                                  rdy_valid;
  gdb_ctrn_rdy_t                         rdy;
  gdb_announce_t                         announce;
  logic          [ShadowCodeW-1:0]       shadow_rdata;
  logic                                  owned;
  logic                                  fetch_done;
  logic                                  fetch_error;
  logic          [     FrameW-1:0]       frame;
  logic                                  running;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdb_bank_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .desc_valid_i  (desc_valid),
      .desc_i        (desc),
      .enable_i      (enable),
      .preset_done_i (preset_done),
      .rdy_valid_i   (rdy_valid),
      .rdy_i         (rdy),
      .announce_i    (announce),
      .shadow_rdata_i(shadow_rdata),
      .owned_i       (owned),
      .fetch_done_i  (fetch_done),
      .fetch_error_i (fetch_error),
      .stats_resp_i  (1'b0),
      .stats_err_i   (1'b0),
      .mon_busy_i    (1'b0),
      .hop_latency_i (OffsetFieldW'(7))
  );

  // ---------------------------------------------------------------------------
  // Outcome counts
  // ---------------------------------------------------------------------------
  int unsigned swaps = 0;
  int unsigned cancels = 0;
  int unsigned missed = 0;
  int unsigned status_count[256];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.evt.swapped) swaps++;
      if (u_harness.commit_cancel) cancels++;
      if (u_harness.evt.missed) missed++;
      if (u_harness.exec_done) status_count[u_harness.status]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps 0 to 3 and the last six of every frame, one per step time
  // ---------------------------------------------------------------------------
  initial begin
    rdy_valid = 1'b0;
    rdy       = '0;
    frame     = 32'hFFFF_FFFE;
    wait (running);
    for (int unsigned f = 0; f < Frames; f++) begin
      for (int unsigned n = 0; n < StepsShown; n++) begin
        @(negedge clk);
        rdy_valid     = 1'b1;
        rdy.half      = !rdy.half;
        rdy.tag.frame = frame;
        rdy.tag.step  = (n < 4) ? StepW'(n) : FirstLateStep + StepW'(n - 4);
        @(negedge clk);
        rdy_valid = 1'b0;
        repeat (StepCycles - 2) @(negedge clk);
      end
      frame++;
    end
    running = 1'b0;
  end

  // Latched announcement: none, the armed bank or the other bank
  always @(negedge clk) begin
    if ($urandom_range(0, 199) == 0) begin
      announce.valid = ($urandom_range(0, 3) != 0);
      announce.frame = frame[CascFrameW-1:0] - CascFrameW'($urandom_range(0, 1));
      announce.bank  = ($urandom_range(0, 2) != 0) ? u_harness.sched.bank : 1'($urandom);
    end
  end

  // Table fetch answers and shadow reads
  always @(negedge clk) begin
    fetch_done   = (u_harness.u_exec.state_q == 4'd2) && ($urandom_range(0, 15) == 0);
    fetch_error  = ($urandom_range(0, 3) == 0);
    shadow_rdata = '0;
    owned        = ($urandom_range(0, 3) == 0);
    preset_done  = ($urandom_range(0, 39999) == 0) && !u_harness.decide;
  end

  // ---------------------------------------------------------------------------
  // Commands: chain, then commits, maps and loads while steps run
  // ---------------------------------------------------------------------------
  task automatic send(input logic [6:0][31:0] words);
    @(negedge clk);
    while (u_harness.u_exec.state_q != 4'd0) @(negedge clk);
    desc_valid = 1'b1;
    desc       = words;
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  initial begin
    logic [6:0][31:0] words;
    int unsigned position;
    int unsigned length;
    rst_n      = 1'b0;
    desc_valid = 1'b0;
    desc       = '0;
    enable     = 1'b0;
    running    = 1'b0;
    announce   = '0;
    length     = $urandom_range(1, 3);
    position   = $urandom_range(0, length - 1);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    words = '0;
    words[0] = 32'(OpChain);
    words[1] = 32'(position);
    words[2] = 32'(length);
    words[3] = (length == 1 || position == length - 1) ? 32'(RoleTail) :
        (position == 0) ? 32'(RoleHead) : 32'(RoleMid);
    send(words);
    repeat (4) @(negedge clk);
    enable  = 1'b1;
    running = 1'b1;

    while (running) begin
      repeat ($urandom_range(200, 6000)) @(negedge clk);
      words = '0;
      case ($urandom_range(
          0, 9
      ))
        0, 1: begin
          words[0] = 32'(OpMap);
          words[1] = 32'($urandom_range(0, 1));
          words[2] = 32'($urandom_range(0, NumTraffic - 1));
          words[6] = 32'(1);
        end
        2: begin
          words[0] = 32'(OpWload);
          words[1] = 32'($urandom_range(0, 1));
          words[2] = 32'($urandom_range(0, 100));
          words[3] = 32'(1);
        end
        3: begin
          enable = 1'b0;
          repeat ($urandom_range(2, 300)) @(negedge clk);
          enable = 1'b1;
        end
        default: begin
          words[0] = 32'(OpCommit);
          words[1] = ($urandom_range(0, 7) != 0) ? 32'(!u_harness.active_bank) :
              32'(u_harness.active_bank);
          words[2] = frame + FrameW'($urandom_range(0, 2));
        end
      endcase
      if (words[0] != '0) send(words);
    end
    repeat (100) @(negedge clk);

    if (swaps == 0 || cancels == 0 || status_count[StLate] + status_count[StBankBusy] == 0) begin
      $fatal(1, "gdb_bank_formal_tb: outcomes not all reached (%0d swaps, %0d cancels)", swaps,
             cancels);
    end
    $display("gdb_bank_formal_tb: %0d swaps, %0d cancels, %0d missed, %0d late, %0d bank busy",
             swaps, cancels, missed, status_count[StLate], status_count[StBankBusy]);
    $finish;
  end

endmodule
