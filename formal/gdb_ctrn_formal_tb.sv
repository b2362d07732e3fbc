// -----------------------------------------------------------------------------
// gdb_ctrn_formal_tb.sv : paced writer and reader for the gdb_ctrn harness
// -----------------------------------------------------------------------------

module gdb_ctrn_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Steps = 5;
  localparam int unsigned StepWrites = ElemPerGroup * (1 << SubW);

  logic         clk;
  logic         rst_n;
  logic         enable;
  logic         in_valid;
  gdb_lane4_t   lane;
  logic         rd_valid;
  gdb_ctrn_rd_t rd;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdb_ctrn_formal u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .in_valid_i(in_valid),
      .in_i      (lane),
      .rd_valid_i(rd_valid),
      .rd_i      (rd)
  );

  // ---------------------------------------------------------------------------
  // Writer: whole steps, held off while the next half is still owned
  // ---------------------------------------------------------------------------
  int unsigned writes;
  int unsigned steps_written;

  initial begin
    rst_n         = 1'b0;
    enable        = 1'b0;
    in_valid      = 1'b0;
    lane          = '0;
    writes        = 0;
    steps_written = 0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;
    while (steps_written < Steps) begin
      @(negedge clk);
      in_valid = 1'b0;
      if (!u_harness.u_dut.owned_q[u_harness.u_dut.wr_half_q] && $urandom_range(0, 9) < 7) begin
        in_valid      = 1'b1;
        lane.tag.step = StepW'(steps_written);
        lane.elem     = 2'(writes >> SubW);
        lane.index    = StepW'(writes);
        lane.data     = {$urandom, $urandom, $urandom, $urandom, $urandom};
        writes++;
        if (writes == StepWrites) begin
          writes = 0;
          steps_written++;
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (3000) @(negedge clk);
    $display("gdb_ctrn_formal_tb: %0d steps written, %0d read, no assertion failed", steps_written,
             steps_read);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reader: NumBeats reads of each half in the order handed out
  // ---------------------------------------------------------------------------
  logic        read_half;
  int unsigned reads;
  int unsigned steps_read;

  initial begin
    rd_valid   = 1'b0;
    rd         = '0;
    read_half  = 1'b0;
    reads      = 0;
    steps_read = 0;
    forever begin
      @(negedge clk);
      rd_valid = 1'b0;
      if (rst_n && u_harness.u_dut.owned_q[read_half] && $urandom_range(0, 9) < 7) begin
        rd_valid = 1'b1;
        rd.half  = read_half;
        rd.sub   = {SubW'($urandom), SubW'($urandom)};
        reads++;
        if (reads == NumBeats) begin
          reads = 0;
          read_half = !read_half;
          steps_read++;
        end
      end
    end
  end

endmodule
