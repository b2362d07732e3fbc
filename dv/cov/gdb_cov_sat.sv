// -----------------------------------------------------------------------------
// gdb_cov_sat.sv : one cover point per saturation point
// -----------------------------------------------------------------------------

module gdb_cov_sat #(
    parameter int unsigned Points = 1,
    parameter int unsigned Width  = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [Points*Width-1:0] sat_i
);

  for (genvar p = 0; p < Points; p++) begin : g_point
    cp_sat :
    cover property (@(posedge clk_i) disable iff (!rst_ni) |sat_i[p*Width+:Width]);
  end

endmodule
