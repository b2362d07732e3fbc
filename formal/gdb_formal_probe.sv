// -----------------------------------------------------------------------------
// gdb_formal_probe.sv : bound tap on one memory word for proofs
// -----------------------------------------------------------------------------

// Yosys cannot follow a hierarchical reference into a memory, so a bound
// instance takes the word as a port and the harness reads the port.
module gdb_formal_probe #(
    parameter int unsigned Width = 8
) (
    input logic [Width-1:0] word_i
);

  logic unused_word;
  assign unused_word = ^word_i;

endmodule
