// -----------------------------------------------------------------------------
// gdb_fifo_formal_tb.sv : random drive of the gdb_fifo checker harness
// -----------------------------------------------------------------------------

module gdb_fifo_formal_tb;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned WideW = 1100;
  localparam int unsigned DrawW = 1120;

  logic             clk;
  logic             rst_n;
  logic [      3:0] flush;
  logic [      3:0] in_valid;
  logic [      3:0] out_ready;
  logic [      3:0] track;
  logic [DrawW-1:0] data;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Checker harnesses, flop and RAM storage at depths 4 and 5
  // ---------------------------------------------------------------------------
  gdb_fifo_formal #(
      .Depth(4),
      .Width(8)
  ) u_flop_d4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush[0]),
      .in_valid_i (in_valid[0]),
      .in_data_i  (data[7:0]),
      .out_ready_i(out_ready[0]),
      .track_i    (track[0])
  );

  gdb_fifo_formal #(
      .Depth(5),
      .Width(8)
  ) u_flop_d5 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush[1]),
      .in_valid_i (in_valid[1]),
      .in_data_i  (data[15:8]),
      .out_ready_i(out_ready[1]),
      .track_i    (track[1])
  );

  gdb_fifo_formal #(
      .Depth      (4),
      .Width      (WideW),
      .HeadLatency(2)
  ) u_ram_d4 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush[2]),
      .in_valid_i (in_valid[2]),
      .in_data_i  (data[WideW-1:0]),
      .out_ready_i(out_ready[2]),
      .track_i    (track[2])
  );

  gdb_fifo_formal #(
      .Depth      (5),
      .Width      (WideW),
      .HeadLatency(2)
  ) u_ram_d5 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush[3]),
      .in_valid_i (in_valid[3]),
      .in_data_i  (data[DrawW-1-:WideW]),
      .out_ready_i(out_ready[3]),
      .track_i    (track[3])
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Ready and valid rates change every 256 cycles so the FIFOs both fill and
  // drain.
  initial begin
    int unsigned valid_rate;
    int unsigned ready_rate;
    rst_n      = 1'b0;
    flush      = '0;
    in_valid   = '0;
    out_ready  = '0;
    track      = '0;
    data       = '0;
    valid_rate = 50;
    ready_rate = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 256 == 0) begin
        valid_rate = $urandom_range(10, 95);
        ready_rate = $urandom_range(10, 95);
      end
      for (int unsigned lane = 0; lane < 4; lane++) begin
        flush[lane]     = ($urandom_range(0, 99) == 0);
        in_valid[lane]  = ($urandom_range(0, 99) < valid_rate);
        out_ready[lane] = ($urandom_range(0, 99) < ready_rate);
        track[lane]     = ($urandom_range(0, 7) == 0);
      end
      for (int unsigned word = 0; word < DrawW; word += 32) begin
        data[word+:32] = $urandom;
      end
    end
    $display("gdb_fifo_formal_tb: %0d cycles, no assertion failed", Cycles);
    $finish;
  end

endmodule
