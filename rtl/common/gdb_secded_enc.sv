// -----------------------------------------------------------------------------
// gdb_secded_enc.sv : Hsiao SECDED encoder
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_secded_enc #(
    parameter  int unsigned DataW = 32,
    localparam int unsigned CodeW = DataW + gdb_secded_pkg::ChkW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  import gdb_secded_pkg::*;

  logic [ChkW-1:0] check;

  // One parity per check bit, as in gdb_secded_dec
  always_comb begin
    for (int unsigned index = 0; index < ChkW; index++) begin
      check[index] = ^(data_i & CheckRows[index][DataW-1:0]);
    end
  end

  assign code_o = {check, data_i};

  `GDB_ASSERT_INIT(DataFitsColumns, DataW <= NumColumns)

endmodule
