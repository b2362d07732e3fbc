// -----------------------------------------------------------------------------
// gdb_secded_pkg.sv : Hsiao code columns for the SECDED codes
// -----------------------------------------------------------------------------

package gdb_secded_pkg;

  localparam int unsigned ChkW = 7;

  // Data columns: weight-3 values ascending, then weight-5 values ascending
  function automatic logic [ChkW-1:0] column(input int unsigned bit_index);
    int unsigned found;
    found  = 0;
    column = '0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << ChkW); value++) begin
        if ($countones(value[ChkW-1:0]) == weight) begin
          if (found == bit_index) begin
            column = value[ChkW-1:0];
          end
          found++;
        end
      end
    end
  endfunction

  localparam int unsigned NumColumns = 56;

  function automatic logic [NumColumns*ChkW-1:0] column_table();
    for (int unsigned index = 0; index < NumColumns; index++) begin
      column_table[index*ChkW+:ChkW] = column(index);
    end
  endfunction

  // Evaluated once at elaboration, so simulation never recomputes a column
  localparam logic [NumColumns*ChkW-1:0] Columns = column_table();

  // Built from a local copy of the column table, because Verilator re-evaluates Columns at
  // every reference
  function automatic logic [ChkW-1:0][NumColumns-1:0] check_table();
    logic [NumColumns*ChkW-1:0] columns;
    columns = column_table();
    for (int unsigned check = 0; check < ChkW; check++) begin
      for (int unsigned index = 0; index < NumColumns; index++) begin
        check_table[check][index] = columns[index*ChkW+check];
      end
    end
  endfunction

  localparam logic [ChkW-1:0][NumColumns-1:0] CheckRows = check_table();

endpackage
