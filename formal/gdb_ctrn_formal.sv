// -----------------------------------------------------------------------------
// gdb_ctrn_formal.sv : formal checker harness for gdb_ctrn half ownership
// -----------------------------------------------------------------------------

module gdb_ctrn_formal
  import gdb_pkg::*;
(
    input logic         clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic         enable_i,
    input logic         in_valid_i,
    input gdb_lane4_t   in_i,
    input logic         rd_valid_i,
    input gdb_ctrn_rd_t rd_i
);

  logic           rdy_valid;
  gdb_ctrn_rdy_t  rdy;
  gdb_ctrn_data_t rd_data;

  gdb_ctrn u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .rdy_valid_o(rdy_valid),
      .rdy_o      (rdy),
      .rd_valid_i (rd_valid_i),
      .rd_i       (rd_i),
      .rd_data_o  (rd_data)
  );

  logic unused_data;
  assign unused_data = ^{rd_data, rdy.tag};

  // ---------------------------------------------------------------------------
  // Writer and reader positions
  // ---------------------------------------------------------------------------
  // The writer fills a half from its first write of a step until its last
  // write reaches the RAM. The reader holds a half while a read is requested
  // or at the RAM.
  logic       write_open;
  logic       read_at_ram;
  logic [1:0] owned;

  assign write_open  = u_dut.wr_cnt_q != '0;
  assign read_at_ram = u_dut.rd_en_q;
  assign owned       = u_dut.owned_q;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The reader asks only for a half it was given and not yet released, and
  // the writer starts no step into a half that is still held. These are the
  // contracts of the unit's neighbours.
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    assume (rst_ni == started_q);
    if (enable_i && rd_valid_i) assume (owned[rd_i.half]);
    if (enable_i && in_valid_i) assume (!owned[u_dut.wr_half_q]);
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  RamNoSharedHalf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_dut.wr_en_q && read_at_ram && u_dut.wr_ram_half_q == u_dut.rd_half_q));

  ReadNotFilling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(read_at_ram && write_open && u_dut.wr_half_q == u_dut.rd_half_q));

  OwnedNotFilling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_open && owned[u_dut.wr_half_q]));

  LastWriteNotOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_dut.wr_en_q && owned[u_dut.wr_ram_half_q]));

  ReadyNamesFilledHalf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rdy_valid && u_dut.wr_en_q) || rdy.half == u_dut.wr_ram_half_q);

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  RamNoSharedHalfSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.wr_en_q && read_at_ram |-> u_dut.wr_ram_half_q != u_dut.rd_half_q);

  ReadNotFillingSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && rd_valid_i |=> !(write_open && u_dut.wr_half_q == u_dut.rd_half_q));

  OwnedNotFillingSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_open |-> !owned[u_dut.wr_half_q]);

  LastWriteNotOwnedSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && in_valid_i |=> !owned[u_dut.wr_ram_half_q]);

  ReadyNamesFilledSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdy_valid && u_dut.wr_en_q |-> rdy.half == u_dut.wr_ram_half_q);

`endif

endmodule
