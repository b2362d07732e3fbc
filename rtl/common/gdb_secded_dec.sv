// -----------------------------------------------------------------------------
// gdb_secded_dec.sv : Hsiao SECDED decoder
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_secded_dec #(
    parameter  int unsigned DataW = 32,
    localparam int unsigned CodeW = DataW + gdb_secded_pkg::ChkW
) (
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             sec_o,
    output logic             ded_o
);

  import gdb_secded_pkg::*;

  logic [ ChkW-1:0] syndrome;
  logic [DataW-1:0] flip;

  // One parity per check bit. Verilator turns a conditional XOR over the
  // data bits into a chain of DataW selects, evaluated for every decoder in
  // every cycle.
  always_comb begin
    for (int unsigned check = 0; check < ChkW; check++) begin
      syndrome[check] = code_i[DataW+check] ^ (^(code_i[DataW-1:0] & CheckRows[check][DataW-1:0]));
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DataW; d++) begin
      flip[d] = (syndrome == Columns[d*ChkW+:ChkW]);
    end
  end

  assign data_o = code_i[DataW-1:0] ^ flip;
  assign sec_o  = (|flip) || ($countones(syndrome) == 1);
  assign ded_o  = (syndrome != '0) && !sec_o;

  `GDB_ASSERT_INIT(DataFitsColumns, DataW <= NumColumns)

endmodule
