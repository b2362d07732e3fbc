// -----------------------------------------------------------------------------
// gdb_cmd_sweep.sv : reset-time table and shadow sweep
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_sweep
  import gdb_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output gdb_tbl_wr_t                          tbl_o,
    output logic                                 shadow_clear_o,
    output logic        [$clog2(NumTraffic)-1:0] shadow_addr_o,
    output logic                                 done_o
);

  localparam int unsigned ShadowAddrW = $clog2(NumTraffic);
  localparam int unsigned Words = NumBeats;

  logic [ShadowAddrW:0] index_q;
  logic live_q, done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      index_q <= '0;
      done_q  <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (live_q && !done_q) begin
        index_q <= index_q + 1'b1;
        if (index_q == (ShadowAddrW + 1)'(NumTraffic - 1)) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    tbl_o        = '0;
    tbl_o.valid  = live_q && !done_q && (index_q < (ShadowAddrW + 1)'(Words));
    tbl_o.target = TblWgt;
    tbl_o.sweep  = 1'b1;
    tbl_o.addr   = TblAddrW'(index_q);
  end

  assign shadow_clear_o = live_q && !done_q;
  assign shadow_addr_o  = index_q[ShadowAddrW-1:0];
  assign done_o         = done_q;

  `GDB_ASSERT_INIT(SweepCoversWords, NumTraffic >= NumBeats)
  `GDB_ASSERT(DoneHolds, done_q |=> done_q, clk_i, rst_ni)
  `GDB_ASSERT(IndexBounded, index_q <= (ShadowAddrW + 1)'(NumTraffic), clk_i, rst_ni)

endmodule
