// -----------------------------------------------------------------------------
// gdb_fifo.sv : synchronous first-word fall-through FIFO
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fifo #(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned Width = 32,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic [ CntW-1:0] count_o
);

  import gdb_ram_pkg::FlopMaxBits;

  logic push, pop;
  logic [CntW-1:0] count_d, count_q;

  assign in_ready_o = (count_q != CntW'(Depth));
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else begin
      count_d = count_q + CntW'(push) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  if (Depth * Width <= FlopMaxBits) begin : g_flop

    // -------------------------------------------------------------------------
    // Flop storage
    // -------------------------------------------------------------------------
    logic [Width-1:0] mem_q[Depth];
    logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
        if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push && !flush_i) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end

    assign out_valid_o = (count_q != '0);
    assign out_data_o  = mem_q[rd_ptr_q];

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // RAM storage with a two-entry output stage
    // -------------------------------------------------------------------------
    logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
    logic [ CntW-1:0] stored_q;
    logic             inflight_q;
    logic [      1:0] out_count_q;
    logic [Width-1:0] out_q       [2];
    logic [Width-1:0] ram_rdata;
    logic             issue;
    logic [      1:0] out_count_d;

    // Keep a read in flight only while the output stage has room for it
    assign issue = (stored_q != '0) && !flush_i &&
        ((2'(out_count_q) + 2'(inflight_q) - 2'(pop)) < 2'd2);

    gdb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (push && !flush_i),
        .waddr_i(wr_ptr_q),
        .wdata_i(in_data_i),
        .re_i   (issue),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_comb begin
      out_count_d = out_count_q - 2'(pop) + 2'(inflight_q);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        stored_q    <= '0;
        inflight_q  <= 1'b0;
        out_count_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        stored_q    <= '0;
        inflight_q  <= 1'b0;
        out_count_q <= '0;
      end else begin
        if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
        if (issue) rd_ptr_q <= next_ptr(rd_ptr_q);
        stored_q    <= stored_q + CntW'(push) - CntW'(issue);
        inflight_q  <= issue;
        out_count_q <= out_count_d;
      end
    end

    // Output stage: entry 0 is the head
    always_ff @(posedge clk_i) begin
      if (pop) begin
        out_q[0] <= out_q[1];
      end
      if (inflight_q) begin
        if (out_count_q - 2'(pop) == 2'd0) begin
          out_q[0] <= ram_rdata;
        end else begin
          out_q[1] <= ram_rdata;
        end
      end
    end

    assign out_valid_o = (out_count_q != '0);
    assign out_data_o  = out_q[0];

    `GDB_ASSERT(OutStageBound, out_count_q <= 2'd2, clk_i, rst_ni)
    `GDB_ASSERT(StoredBound, stored_q <= CntW'(Depth), clk_i, rst_ni)

  end

  `GDB_ASSERT(CountInRange, {1'b0, count_q} <= (CntW + 1)'(Depth), clk_i, rst_ni)
  // verilog_format: off
  `GDB_ASSERT(OutStable,
              out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  // verilog_format: on

endmodule
