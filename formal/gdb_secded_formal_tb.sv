// -----------------------------------------------------------------------------
// gdb_secded_formal_tb.sv : error sweep of the SECDED checker harness
// -----------------------------------------------------------------------------

module gdb_secded_formal_tb;

  localparam int unsigned Words = 8;
  localparam int unsigned Code36W = 43;

  logic               clk;
  logic               rst_n;
  logic        [35:0] data;
  logic        [ 5:0] first;
  logic        [ 5:0] second;
  int unsigned        checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Checker harnesses, weight and map codes
  // ---------------------------------------------------------------------------
  gdb_secded_formal #(
      .DataW(32)
  ) u_data32 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (data[31:0]),
      .first_i (first),
      .second_i(second)
  );

  gdb_secded_formal #(
      .DataW(36)
  ) u_data36 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (data),
      .first_i (first),
      .second_i(second)
  );

  // ---------------------------------------------------------------------------
  // Every error pair on a few random words
  // ---------------------------------------------------------------------------
  // Pairs past the 39-bit code are checked by the 36-bit harness only
  initial begin
    rst_n   = 1'b0;
    data    = '0;
    first   = 6'd0;
    second  = 6'd1;
    checked = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned word = 0; word < Words; word++) begin
      for (int unsigned a = 0; a < Code36W; a++) begin
        for (int unsigned b = 0; b < Code36W; b++) begin
          if (a != b) begin
            @(negedge clk);
            data   = {$urandom, $urandom} >> 28;
            first  = 6'(a);
            second = 6'(b);
            checked++;
          end
        end
      end
    end
    @(negedge clk);
    $display("gdb_secded_formal_tb: %0d error pairs, no assertion failed", checked);
    $finish;
  end

endmodule
