// -----------------------------------------------------------------------------
// gdb_cmd_ring.sv : descriptor prefetch, posted status, consumer index
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_ring
  import gdb_pkg::*;
#(
    parameter int unsigned DescDepth   = 8,
    parameter int unsigned BurstDesc   = 4,
    parameter int unsigned MaxReads    = 2,
    parameter int unsigned StatusDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring registers
    input  logic        ready_i,
    input  logic [31:0] base_i,
    input  logic [15:0] size_i,
    input  logic [15:0] prod_i,
    input  logic        cfg_wr_i,
    output logic [15:0] cons_o,
    output logic        busy_o,

    // Descriptor reads, ring ID
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [AxiAddrW-1:0] ar_addr_o,
    output logic [         7:0] ar_len_o,
    input  logic                r_valid_i,
    input  logic [AxiDataW-1:0] r_data_i,
    // SLVERR and DECERR both set bit 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                r_last_i,

    // Status words toward the write arbiter
    output logic                st_valid_o,
    input  logic                st_take_i,
    output logic [AxiAddrW-1:0] st_addr_o,
    output logic [AxiDataW-1:0] st_data_o,
    output logic [AxiStrbW-1:0] st_strb_o,
    input  logic                st_resp_i,
    input  logic                st_err_i,

    // Execution
    output logic              desc_valid_o,
    output logic [ 6:0][31:0] desc_o,
    input  logic              exec_done_i,
    input  logic [ 7:0]       exec_status_i,
    input  logic [15:0]       exec_detail_i,

    // Events
    output logic        cmd_done_o,
    output logic        cmd_error_o,
    output logic        ring_error_o,
    output logic [31:0] ring_error_addr_o
);

  localparam int unsigned DescPtrW = $clog2(DescDepth);
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);
  localparam int unsigned StPtrW = $clog2(StatusDepth);
  localparam int unsigned StCntW = $clog2(StatusDepth + 1);
  localparam int unsigned ReadW = $clog2(MaxReads + 1);
  localparam int unsigned PageDesc = 4096 / 32;

  function automatic logic [15:0] ring_dist(input logic [15:0] to, input logic [15:0] from,
                                            input logic [15:0] size);
    return (to >= from) ? to - from : to - from + size;
  endfunction

  function automatic logic [15:0] ring_step(input logic [15:0] index, input logic [15:0] count,
                                            input logic [15:0] size);
    logic [16:0] next;
    next = 17'(index) + 17'(count);
    return (next >= 17'(size)) ? 16'(next - 17'(size)) : 16'(next);
  endfunction

  function automatic logic [31:0] desc_addr(input logic [31:0] base, input logic [15:0] index);
    return base + {11'b0, index, 5'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Indices: fetch runs ahead of execution, execution ahead of the consumer
  // ---------------------------------------------------------------------------
  logic [15:0] fetch_index_q, exec_index_q, cons_q;
  logic [DescCntW-1:0] alloc_q;
  logic [ReadW-1:0] reads_q;
  logic stale_q, exec_busy_q;

  // RING_BASE, RING_SIZE and RING_PROD are taken into flops of the ring first,
  // so the ring arithmetic starts from a register of this module. The copy of
  // RING_PROD clears with a configuration write, as the register does.
  logic [31:0] base_q;
  logic [15:0] prod_q, size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      prod_q <= '0;
      size_q <= '0;
    end else begin
      base_q <= base_i;
      prod_q <= cfg_wr_i ? '0 : prod_i;
      size_q <= size_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic [15:0] avail, to_end, to_page, room, burst, fetched_span, posted_span;
  logic [31:0] fetch_addr;
  logic request, ar_fire, last_fire, stale, flush;
  logic        ar_valid_q;
  logic [31:0] ar_addr_q;
  logic [ 7:0] ar_len_q;

  assign fetch_addr = desc_addr(base_q, fetch_index_q);
  assign avail      = ring_dist(prod_q, fetch_index_q, size_q);
  assign to_end     = size_q - fetch_index_q;
  assign to_page    = 16'(PageDesc) - 16'(fetch_addr[11:5]);
  assign room       = 16'(DescDepth) - 16'(alloc_q);

  always_comb begin
    burst = 16'(BurstDesc);
    if (avail < burst) burst = avail;
    if (to_end < burst) burst = to_end;
    if (to_page < burst) burst = to_page;
    if (room < burst) burst = room;
  end

  // Fetched descriptors that RING_PROD no longer covers are dropped and read again
  assign fetched_span = ring_dist(fetch_index_q, exec_index_q, size_q);
  assign posted_span = ring_dist(prod_q, exec_index_q, size_q);
  assign stale = fetched_span > posted_span;
  assign flush = (stale_q || stale) && !ar_valid_q && reads_q == '0 && !exec_busy_q;

  assign request = ready_i && !cfg_wr_i && size_q != '0 && !ar_valid_q && !stale &&
                   !stale_q && burst != '0 && reads_q < ReadW'(MaxReads);
  assign ar_fire = ar_valid_q && ar_ready_i;
  assign last_fire = r_valid_i && r_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      reads_q    <= '0;
    end else begin
      if (request) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= fetch_addr;
        ar_len_q   <= 8'({burst[2:0], 1'b0} - 4'd1);
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      reads_q <= reads_q + ReadW'(request) - ReadW'(last_fire);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // ---------------------------------------------------------------------------
  // Descriptor buffer, allocated at request so every beat finds a place
  // ---------------------------------------------------------------------------
  gdb_cmd_ring_entry_t [DescDepth-1:0] entry_q;
  logic [DescDepth-1:0] full_q;
  logic [DescPtrW-1:0] fill_q, head_q;
  logic half_q;
  logic issue, head_ready, status_room;

  logic [StCntW-1:0] st_count_q;
  assign status_room = (st_count_q + StCntW'(exec_busy_q)) < StCntW'(StatusDepth);
  assign head_ready = full_q[head_q];
  assign issue       = head_ready && !exec_busy_q && status_room && !stale && !stale_q &&
                       (exec_index_q != prod_q);

  function automatic logic [DescPtrW-1:0] ptr_step(input logic [DescPtrW-1:0] ptr);
    return (ptr == DescPtrW'(DescDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      full_q  <= '0;
      fill_q  <= '0;
      head_q  <= '0;
      half_q  <= 1'b0;
    end else if (cfg_wr_i || flush) begin
      full_q <= '0;
      fill_q <= '0;
      head_q <= '0;
      half_q <= 1'b0;
    end else begin
      if (r_valid_i) begin
        // Word 7, the status word, is not kept
        if (half_q) begin
          entry_q[fill_q].words[6:4] <= r_data_i[95:0];
          entry_q[fill_q].error      <= entry_q[fill_q].error || r_resp_i[1];
          full_q[fill_q]             <= 1'b1;
          fill_q                     <= ptr_step(fill_q);
        end else begin
          entry_q[fill_q].words[3:0] <= r_data_i;
          entry_q[fill_q].error      <= r_resp_i[1];
        end
        half_q <= !half_q;
      end
      if (issue) begin
        full_q[head_q] <= 1'b0;
        head_q         <= ptr_step(head_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_index_q <= '0;
      exec_index_q  <= '0;
      alloc_q       <= '0;
      stale_q       <= 1'b0;
      exec_busy_q   <= 1'b0;
    end else if (cfg_wr_i) begin
      fetch_index_q <= '0;
      exec_index_q  <= '0;
      alloc_q       <= '0;
      stale_q       <= 1'b0;
    end else begin
      if (flush) begin
        fetch_index_q <= exec_index_q;
        alloc_q       <= '0;
        stale_q       <= 1'b0;
      end else begin
        if (stale) stale_q <= 1'b1;
        if (request) fetch_index_q <= ring_step(fetch_index_q, burst, size_q);
        alloc_q <= alloc_q + (request ? DescCntW'(burst) : '0) - DescCntW'(issue);
      end
      if (issue) exec_index_q <= ring_step(exec_index_q, 16'd1, size_q);
      if (issue && !entry_q[head_q].error) begin
        exec_busy_q <= 1'b1;
      end else if (exec_done_i) begin
        exec_busy_q <= 1'b0;
      end
    end
  end

  assign desc_valid_o = issue && !entry_q[head_q].error;
  assign desc_o       = entry_q[head_q].words;

  // ---------------------------------------------------------------------------
  // Posted status words, written and retired in ring order
  // ---------------------------------------------------------------------------
  gdb_cmd_ring_status_t [StatusDepth-1:0] st_q;
  logic [StPtrW-1:0] st_push_q, st_send_q, st_pop_q;
  logic [StCntW-1:0] st_unsent_q;
  logic st_push, fetch_fail;
  gdb_cmd_ring_status_t st_new;

  assign fetch_fail = issue && entry_q[head_q].error;
  assign st_push    = exec_done_i || fetch_fail;
  always_comb begin
    st_new.index  = exec_index_q;
    st_new.status = StRingError;
    st_new.detail = '0;
    if (exec_done_i) begin
      // The executed descriptor is the one before the execution index
      st_new.index  = (exec_index_q == '0) ? size_q - 16'd1 : exec_index_q - 16'd1;
      st_new.status = exec_status_i;
      st_new.detail = exec_detail_i;
    end
  end

  function automatic logic [StPtrW-1:0] st_step(input logic [StPtrW-1:0] ptr);
    return (ptr == StPtrW'(StatusDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q        <= '0;
      st_push_q   <= '0;
      st_send_q   <= '0;
      st_pop_q    <= '0;
      st_count_q  <= '0;
      st_unsent_q <= '0;
      cons_q      <= '0;
    end else begin
      if (st_push) begin
        st_q[st_push_q] <= st_new;
        st_push_q       <= st_step(st_push_q);
      end
      if (st_take_i) st_send_q <= st_step(st_send_q);
      if (st_resp_i) st_pop_q <= st_step(st_pop_q);
      st_count_q  <= st_count_q + StCntW'(st_push) - StCntW'(st_resp_i);
      st_unsent_q <= st_unsent_q + StCntW'(st_push) - StCntW'(st_take_i);
      if (cfg_wr_i) begin
        cons_q <= '0;
      end else if (st_resp_i) begin
        cons_q <= ring_step(cons_q, 16'd1, size_q);
      end
    end
  end

  gdb_cmd_ring_status_t st_send;
  // The detail of a retired word is not needed again
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_cmd_ring_status_t st_done;
  /* verilator lint_on UNUSEDSIGNAL */
  assign st_send = st_q[st_send_q];
  assign st_done = st_q[st_pop_q];
  assign st_valid_o = (st_unsent_q != '0);
  assign st_addr_o = desc_addr(base_q, st_send.index) + 32'd16;
  assign st_data_o = {st_send.detail, 8'b0, st_send.status, 96'b0};
  assign st_strb_o = 16'hF000;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [31:0] head_addr, done_addr;

  assign cmd_done_o = st_resp_i && !st_err_i;
  assign cmd_error_o = st_resp_i && !st_err_i && (st_done.status != StOk);
  assign ring_error_o = (st_resp_i && st_err_i) || fetch_fail;
  assign head_addr = desc_addr(base_q, exec_index_q);
  assign done_addr = desc_addr(base_q, st_done.index);
  assign ring_error_addr_o = fetch_fail ? head_addr : done_addr;

  assign cons_o = cons_q;
  assign busy_o = ar_valid_q || reads_q != '0 || alloc_q != '0 || exec_busy_q ||
                  st_count_q != '0 || stale_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_STABLE_UNTIL_READY(ArHeld, ar_valid_o, ar_ready_i, {ar_addr_o, ar_len_o}, clk_i,
                                 rst_ni)
  `GDB_ASSERT(BeatHasPlace, r_valid_i |-> !full_q[fill_q] && alloc_q != '0, clk_i, rst_ni)
  `GDB_ASSERT(NoBeatWithoutRead, r_valid_i |-> reads_q != '0, clk_i, rst_ni)
  `GDB_ASSERT(ReadsBounded, reads_q <= ReadW'(MaxReads), clk_i, rst_ni)
  `GDB_ASSERT(AllocBounded, alloc_q <= DescCntW'(DescDepth), clk_i, rst_ni)
  `GDB_ASSERT(StatusBounded, st_count_q <= StCntW'(StatusDepth), clk_i, rst_ni)
  `GDB_ASSERT(SentBeforeAnswered, st_resp_i |-> st_count_q > st_unsent_q, clk_i, rst_ni)
  `GDB_ASSERT(TakeOnlyValid, st_take_i |-> st_valid_o, clk_i, rst_ni)
  `GDB_ASSERT(OnePush, !(exec_done_i && fetch_fail), clk_i, rst_ni)
  `GDB_ASSERT(DoneWhileBusy, exec_done_i |-> exec_busy_q, clk_i, rst_ni)
  `GDB_ASSERT(No4kCross, ar_valid_o |-> (ar_addr_o[11:0] + {ar_len_o, 4'b0}) < 13'h1000, clk_i,
              rst_ni)
  `GDB_ASSERT(NoConfigWhileBusy, cfg_wr_i |-> !busy_o, clk_i, rst_ni)
  `GDB_ASSERT(ProdCopyClears, cfg_wr_i |=> prod_q == '0, clk_i, rst_ni)

endmodule
