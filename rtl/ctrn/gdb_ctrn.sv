// -----------------------------------------------------------------------------
// gdb_ctrn.sv : ping-pong corner turn with two read copies
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ctrn
  import gdb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           enable_i,
    input  logic           in_valid_i,
    input  gdb_lane4_t     in_i,
    output logic           rdy_valid_o,
    output gdb_ctrn_rdy_t  rdy_o,
    input  logic           rd_valid_i,
    input  gdb_ctrn_rd_t   rd_i,
    output gdb_ctrn_data_t rd_data_o
);

  // ---------------------------------------------------------------------------
  // Organization
  // ---------------------------------------------------------------------------
  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumCopies = NumPipes;
  localparam int unsigned Depth = 1 << SubW;
  localparam int unsigned LaneW = unsigned'($bits(gdb_cplx18_t));
  localparam int unsigned WordW = NumGroups * LaneW;
  localparam int unsigned StepWrites = ElemPerGroup * Depth;
  localparam int unsigned WrCntW = $clog2(StepWrites);
  localparam int unsigned RdCntW = $clog2(NumBeats + 1);

  typedef logic [WordW-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic wr_half_d, wr_half_q;
  logic [WrCntW-1:0] wr_cnt_d, wr_cnt_q;
  gdb_stag_t wr_tag_d, wr_tag_q;
  logic wr_en_d, wr_en_q;
  logic wr_last;
  logic [ElemW-1:0] wr_elem_d, wr_elem_q;
  logic [SubW-1:0] wr_addr_d, wr_addr_q;
  word_t wr_data_d, wr_data_q;
  logic wr_ram_half_d, wr_ram_half_q;
  logic rdy_valid_d, rdy_valid_q;
  gdb_ctrn_rdy_t rdy_d, rdy_q;

  assign wr_en_d = enable_i && in_valid_i;
  assign wr_last = wr_en_d && (wr_cnt_q == WrCntW'(StepWrites - 1));
  assign wr_elem_d = in_i.elem;
  assign wr_addr_d = bitrev_sub(in_i.index);
  assign wr_data_d = word_t'(in_i.data);
  assign wr_ram_half_d = wr_half_q;

  always_comb begin
    wr_cnt_d    = wr_cnt_q;
    wr_half_d   = wr_half_q;
    wr_tag_d    = wr_tag_q;
    rdy_valid_d = 1'b0;
    rdy_d       = rdy_q;
    if (!enable_i) begin
      wr_cnt_d  = '0;
      wr_half_d = 1'b0;
    end else if (wr_en_d) begin
      wr_cnt_d = wr_cnt_q + 1'b1;
      if (wr_cnt_q == '0) begin
        wr_tag_d = in_i.tag;
      end
      if (wr_last) begin
        wr_cnt_d    = '0;
        wr_half_d   = !wr_half_q;
        rdy_valid_d = 1'b1;
        rdy_d.half  = wr_half_q;
        rdy_d.tag   = (wr_cnt_q == '0) ? in_i.tag : wr_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cnt_q      <= '0;
      wr_half_q     <= 1'b0;
      wr_en_q       <= 1'b0;
      wr_ram_half_q <= 1'b0;
      wr_elem_q     <= '0;
      rdy_valid_q   <= 1'b0;
      rdy_q         <= '0;
    end else begin
      wr_cnt_q      <= wr_cnt_d;
      wr_half_q     <= wr_half_d;
      wr_en_q       <= wr_en_d;
      wr_ram_half_q <= wr_ram_half_d;
      wr_elem_q     <= wr_elem_d;
      rdy_valid_q   <= rdy_valid_d;
      rdy_q         <= rdy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_tag_q  <= wr_tag_d;
    wr_addr_q <= wr_addr_d;
    wr_data_q <= wr_data_d;
  end

  // The pulse leaves with the last write at the RAM, so a read issued in the
  // pulse cycle reaches the RAM after the write.
  assign rdy_valid_o = rdy_valid_q;
  assign rdy_o       = rdy_q;

  // ---------------------------------------------------------------------------
  // Read request register
  // ---------------------------------------------------------------------------
  logic rd_en_d, rd_en_q;
  logic rd_half_q;
  logic [NumCopies-1:0][SubW-1:0] rd_sub_q;
  logic rd_out_half_q;

  assign rd_en_d = enable_i && rd_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q       <= 1'b0;
      rd_half_q     <= 1'b0;
      rd_out_half_q <= 1'b0;
    end else begin
      rd_en_q   <= rd_en_d;
      rd_half_q <= rd_i.half;
      if (rd_en_q) begin
        rd_out_half_q <= rd_half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_sub_q <= rd_i.sub;
  end

  // ---------------------------------------------------------------------------
  // RAMs: half x copy x element index
  // ---------------------------------------------------------------------------
  // The RAMs sit on macros even where they would fit under the flop limit,
  // because the 16 arrays of the reduced configuration would be 36,864 flops.
  word_t ram_rdata[NumHalves][NumCopies][ElemPerGroup];

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    for (genvar q = 0; q < NumCopies; q++) begin : g_copy
      for (genvar i = 0; i < ElemPerGroup; i++) begin : g_elem
        logic ram_we;
        logic ram_re;

        assign ram_we = wr_en_q && (wr_ram_half_q == 1'(unsigned'(h))) &&
            (wr_elem_q == ElemW'(unsigned'(i)));
        assign ram_re = rd_en_q && (rd_half_q == 1'(unsigned'(h)));

        gdb_ram_sp #(
            .Depth  (Depth),
            .Width  (WordW),
            .OnMacro(1'b1)
        ) u_ram (
            .clk_i  (clk_i),
            .req_i  (ram_we || ram_re),
            .we_i   (ram_we),
            .addr_i (ram_we ? wr_addr_q : rd_sub_q[q]),
            .wdata_i(wr_data_q),
            .rdata_o(ram_rdata[h][q][i])
        );

        `GDB_ASSERT(NoPortConflict, !(ram_we && ram_re), clk_i, rst_ni)
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: element ElemPerGroup g + i sits in group g of RAM i
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NumCopies; q++) begin
      for (int unsigned i = 0; i < ElemPerGroup; i++) begin
        for (int unsigned g = 0; g < NumGroups; g++) begin
          rd_data_o[q][ElemPerGroup*g+i] = ram_rdata[rd_out_half_q][q][i][g*LaneW+:LaneW];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half ownership
  // ---------------------------------------------------------------------------
  // A half is owned by the reader from its ready pulse until the reader has
  // taken NumBeats reads from it.
  logic [NumHalves-1:0] owned_d, owned_q;
  logic [NumHalves-1:0][RdCntW-1:0] rd_cnt_d, rd_cnt_q;

  always_comb begin
    owned_d  = owned_q;
    rd_cnt_d = rd_cnt_q;
    if (!enable_i) begin
      owned_d  = '0;
      rd_cnt_d = '0;
    end else begin
      if (rd_en_d) begin
        if (rd_cnt_q[rd_i.half] == RdCntW'(NumBeats - 1)) begin
          rd_cnt_d[rd_i.half] = '0;
          owned_d[rd_i.half]  = 1'b0;
        end else begin
          rd_cnt_d[rd_i.half] = rd_cnt_q[rd_i.half] + 1'b1;
        end
      end
      if (rdy_valid_q) begin
        owned_d[rdy_q.half]  = 1'b1;
        rd_cnt_d[rdy_q.half] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q  <= '0;
      rd_cnt_q <= '0;
    end else begin
      owned_q  <= owned_d;
      rd_cnt_q <= rd_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic writing;
  assign writing = wr_en_d || (wr_cnt_q != '0);

  `GDB_ASSERT(ReadOwnedHalf, enable_i && rd_valid_i |-> owned_q[rd_i.half], clk_i, rst_ni)
  `GDB_ASSERT(ReadNotWriteHalf, enable_i && rd_valid_i && writing |-> rd_i.half != wr_half_q,
              clk_i, rst_ni)
  `GDB_ASSERT(NoRewriteBeforeRelease, wr_en_d |-> !owned_q[wr_half_q], clk_i, rst_ni)
  `GDB_ASSERT(WriteOrder, wr_en_d |-> in_i.elem == wr_cnt_q[WrCntW-1-:ElemW], clk_i, rst_ni)
  `GDB_ASSERT(RdyPulse, rdy_valid_o |=> !rdy_valid_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(RdyKnown, rdy_valid_o, clk_i, rst_ni)

endmodule
