// -----------------------------------------------------------------------------
// gdb_axi_mem.sv : AXI4 subordinate memory model for testbenches
// -----------------------------------------------------------------------------
//
// Sparse memory of 16-byte beats behind an AXI4 subordinate port. Read and
// write latencies, random ready and valid backpressure and error responses
// are set at run time through the variables and functions below, one read
// beat can be held back at its address (hold_read), and the memory is
// preloaded and inspected directly (write32, read32, write_beat, read_beat).
// Bursts are served in order of arrival, and up to MaxReads read
// and MaxWrites write bursts are taken before ARREADY or AWREADY drops. With
// id_interleave set, read beats and write responses of different IDs are
// returned in random order, beat by beat, while each ID keeps its own order.
// A burst that crosses 4 kB, a size other than the bus width, a write burst
// longer than MaxWriteBeats or a write ID outside aw_id_mask is reported with
// $error and counted in protocol_errors. So is a cov header burst (ID
// cov_id) sent before every entry burst of its block had its response.

module gdb_axi_mem #(
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 128,
    parameter int unsigned IdW       = 4,
    parameter int unsigned MaxReads      = 8,
    parameter int unsigned MaxWrites     = 4,
    parameter int unsigned MaxWriteBeats = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               awvalid_i,
    output logic               awready_o,
    input  logic [    IdW-1:0] awid_i,
    input  logic [  AddrW-1:0] awaddr_i,
    input  logic [        7:0] awlen_i,
    input  logic [        2:0] awsize_i,
    input  logic [        1:0] awburst_i,
    input  logic               wvalid_i,
    output logic               wready_o,
    input  logic [  DataW-1:0] wdata_i,
    input  logic [DataW/8-1:0] wstrb_i,
    input  logic               wlast_i,
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic [    IdW-1:0] bid_o,
    output logic [        1:0] bresp_o,
    input  logic               arvalid_i,
    output logic               arready_o,
    input  logic [    IdW-1:0] arid_i,
    input  logic [  AddrW-1:0] araddr_i,
    input  logic [        7:0] arlen_i,
    input  logic [        2:0] arsize_i,
    input  logic [        1:0] arburst_i,
    output logic               rvalid_o,
    input  logic               rready_i,
    output logic [    IdW-1:0] rid_o,
    output logic [  DataW-1:0] rdata_o,
    output logic [        1:0] rresp_o,
    output logic               rlast_o
);

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  typedef logic [DataW-1:0] beat_t;

  typedef struct {
    logic [IdW-1:0]   id;
    logic [AddrW-1:0] addr;
    int unsigned      len;
    longint unsigned  due;
    int               err_beat;  // first erroring beat, -1 for none
    logic [1:0]       err_resp;
    int unsigned      beat;
  } burst_t;

  typedef struct {
    logic [IdW-1:0]  id;
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  typedef struct {
    beat_t              data;
    logic [DataW/8-1:0] strb;
    logic               last;
  } wbeat_t;

  // ---------------------------------------------------------------------------
  // Run-time settings
  // ---------------------------------------------------------------------------
  int unsigned rd_latency = 200;  // cycles from AR to the first R beat
  int unsigned wr_latency = 20;  // cycles from the last W beat to B
  int unsigned ar_ready_pct = 100;  // chance that a ready or valid is offered
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;

  // Address range errors: beats in [err_lo, err_hi) answer err_resp
  logic [AddrW-1:0] err_lo = '0, err_hi = '0;
  bit err_rd = 1'b0, err_wr = 1'b0;
  logic [1:0] err_resp = 2'b10;

  // Nth-burst errors, counted from the arming call (1 = next burst)
  int unsigned rd_err_nth = 0, rd_err_from_beat = 0;
  int unsigned        wr_err_nth = 0;
  logic        [ 1:0] nth_resp = 2'b10;

  // Error on the next write burst of one ID, -1 for none
  int                 wr_err_id = -1;
  logic        [ 1:0] id_resp = 2'b10;

  // Reordering between IDs and the write IDs allowed
  bit                 id_interleave = 1'b0;
  logic        [15:0] aw_id_mask = 16'h000F;

  // Read beat at hold_read_addr not offered while hold_read is set, and the
  // cycles it was held back
  bit                 hold_read = 1'b0;
  logic [AddrW-1:0]   hold_read_addr = '0;
  int unsigned        hold_read_cycles = 0;

  // Cov result blocks: entry bursts in address order from the beat after the
  // header, then the one-beat header burst. No entry burst of a block is a
  // single beat, because J (J + 1) / 2 is never 1 modulo 16 for J = 2 to 16.
  int                 cov_id = 3;
  bit                 cov_open = 1'b0;
  logic [AddrW-1:0]   cov_first = '0;
  logic [AddrW-1:0]   cov_next = '0;
  int unsigned        cov_blocks = 0, cov_order_errors = 0;
  int                 cov_unanswered = 0;
  logic [AddrW-1:0]   cov_log_addr[$];
  int unsigned        cov_log_beats[$];

  // Statistics
  int unsigned rd_bursts = 0, wr_bursts = 0, rd_beats = 0, wr_beats = 0;
  int unsigned max_reads_seen = 0, protocol_errors = 0;
  int unsigned max_writes_seen = 0, id_switches = 0;
  int unsigned wr_bursts_id[16];
  int unsigned wr_len_id[16];
  int unsigned b_count_id[16];

  // ---------------------------------------------------------------------------
  // Backdoor access
  // ---------------------------------------------------------------------------
  beat_t mem[longint unsigned];

  function automatic beat_t read_beat(input logic [AddrW-1:0] addr);
    longint unsigned key = longint'(addr >> BeatShift);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void write_beat(input logic [AddrW-1:0] addr, input beat_t data);
    mem[longint'(addr>>BeatShift)] = data;
  endfunction

  function automatic logic [31:0] read32(input logic [AddrW-1:0] addr);
    beat_t b = read_beat(addr);
    return b[32*addr[BeatShift-1:2]+:32];
  endfunction

  function automatic void write32(input logic [AddrW-1:0] addr, input logic [31:0] data);
    beat_t b = read_beat(addr);
    b[32*addr[BeatShift-1:2]+:32] = data;
    write_beat(addr, b);
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic void cov_log_clear();
    cov_log_addr.delete();
    cov_log_beats.delete();
  endfunction

  // Header and entry bursts of the cov blocks, checked as their AW is taken
  function automatic void cov_burst(input logic [AddrW-1:0] addr, input int unsigned beats);
    cov_log_addr.push_back(addr);
    cov_log_beats.push_back(beats);
    if (beats == 1 && cov_open && addr + AddrW'(BeatBytes) == cov_first) begin
      cov_open = 1'b0;
      cov_blocks++;
      if (cov_unanswered != 0) begin
        protocol_errors++;
        cov_order_errors++;
        $error("%m: cov header burst at %h with %0d entry bursts unanswered", addr,
               cov_unanswered);
      end
    end else if (beats == 1) begin
      protocol_errors++;
      cov_order_errors++;
      $error("%m: one-beat cov burst at %h is no header of an open block", addr);
    end else if (!cov_open) begin
      cov_open  = 1'b1;
      cov_first = addr;
      cov_next  = addr + AddrW'(beats * BeatBytes);
    end else begin
      if (addr != cov_next) begin
        protocol_errors++;
        cov_order_errors++;
        $error("%m: cov entry burst at %h, expected at %h", addr, cov_next);
      end
      cov_next = addr + AddrW'(beats * BeatBytes);
    end
    cov_unanswered++;
  endfunction

  // Error set-up
  function automatic void set_error_range(input logic [AddrW-1:0] lo, input logic [AddrW-1:0] hi,
                                          input bit on_reads, input bit on_writes,
                                          input logic [1:0] resp = 2'b10);
    err_lo   = lo;
    err_hi   = hi;
    err_rd   = on_reads;
    err_wr   = on_writes;
    err_resp = resp;
  endfunction

  function automatic void arm_read_error(input int unsigned nth, input int unsigned from_beat = 0,
                                         input logic [1:0] resp = 2'b10);
    rd_err_nth = rd_bursts + nth;
    rd_err_from_beat = from_beat;
    nth_resp = resp;
  endfunction

  function automatic void arm_write_error(input int unsigned nth, input logic [1:0] resp = 2'b10);
    wr_err_nth = wr_bursts + nth;
    nth_resp   = resp;
  endfunction

  function automatic void arm_write_error_id(input int id, input logic [1:0] resp = 2'b10);
    wr_err_id = id;
    id_resp   = resp;
  endfunction

  function automatic void clear_errors();
    err_rd = 1'b0;
    err_wr = 1'b0;
    rd_err_nth = 0;
    wr_err_nth = 0;
    wr_err_id = -1;
  endfunction

  function automatic void set_backpressure(input int unsigned pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    r_valid_pct  = pct;
    b_valid_pct  = pct;
  endfunction

  function automatic bit in_error_range(input logic [AddrW-1:0] addr);
    return addr >= err_lo && addr < err_hi;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  burst_t                reads  [$];
  burst_t                writes [$];
  wbeat_t                wbeats [$];
  bresp_t                bresps [$];
  longint unsigned       cycle;
  int unsigned           w_beat;
  logic            [1:0] w_resp;
  int r_cur, b_cur;
  int r_last_id;

  // Oldest burst of a random ID among those due, or the oldest of all when
  // IDs stay in order; -1 when none is due
  function automatic int pick_read();
    int heads[ $];
    bit seen [16];
    if (reads.size() == 0) return -1;
    if (!id_interleave) return (reads[0].due <= cycle) ? 0 : -1;
    for (int k = 0; k < reads.size(); k++) begin
      if (!seen[reads[k].id]) begin
        seen[reads[k].id] = 1'b1;
        if (reads[k].due <= cycle) heads.push_back(k);
      end
    end
    if (heads.size() == 0) return -1;
    return heads[$urandom_range(heads.size()-1, 0)];
  endfunction

  function automatic int pick_bresp();
    int heads[ $];
    bit seen [16];
    if (bresps.size() == 0) return -1;
    if (!id_interleave) return (bresps[0].due <= cycle) ? 0 : -1;
    for (int k = 0; k < bresps.size(); k++) begin
      if (!seen[bresps[k].id]) begin
        seen[bresps[k].id] = 1'b1;
        if (bresps[k].due <= cycle) heads.push_back(k);
      end
    end
    if (heads.size() == 0) return -1;
    return heads[$urandom_range(heads.size()-1, 0)];
  endfunction

  function automatic void check_burst(input logic [AddrW-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      input string kind);
    if (size != 3'(BeatShift) || burst != 2'b01 ||
        (addr & 32'hFFF) + ((32'(len) + 1) << BeatShift) > 32'h1000 ||
        addr[BeatShift-1:0] != '0) begin
      protocol_errors++;
      $error("%m: %s burst addr %h len %0d size %0d burst %0d breaks the port rules", kind, addr,
             len, size, burst);
    end
  endfunction

  // Outputs are idle before the first reset as well
  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    bid_o     = '0;
    bresp_o   = '0;
    rvalid_o  = 1'b0;
    rid_o     = '0;
    rdata_o   = '0;
    rresp_o   = '0;
    rlast_o   = 1'b0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      r_cur     = -1;
      b_cur     = -1;
      r_last_id = -1;
      cov_open  = 1'b0;
      cov_unanswered = 0;
      w_beat    = 0;
      w_resp    = 2'b00;
      cycle     <= 0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Read addresses
      if (arvalid_i && arready_o) begin
        automatic burst_t b;
        check_burst(araddr_i, arlen_i, arsize_i, arburst_i, "read");
        rd_bursts++;
        b.id       = arid_i;
        b.addr     = araddr_i;
        b.len      = int'(arlen_i) + 1;
        b.due      = cycle + rd_latency;
        b.err_beat = (rd_bursts == rd_err_nth) ? int'(rd_err_from_beat) : -1;
        b.err_resp = nth_resp;
        b.beat     = 0;
        reads.push_back(b);
        if (reads.size() > max_reads_seen) max_reads_seen = reads.size();
      end

      // Read data, one beat of burst r_cur on the bus
      if (rvalid_o && rready_i) begin
        rd_beats++;
        reads[r_cur].beat++;
        if (rlast_o) reads.delete(r_cur);
        r_cur = -1;
      end
      if (!(rvalid_o && !rready_i)) begin
        rvalid_o <= 1'b0;
        rlast_o  <= 1'b0;
        r_cur = pick_read();
        if (r_cur >= 0 && hold_read &&
            reads[r_cur].addr + AddrW'(reads[r_cur].beat << BeatShift) == hold_read_addr) begin
          hold_read_cycles++;
          r_cur = -1;
        end
        if (r_cur >= 0 && chance(r_valid_pct)) begin
          automatic burst_t rb = reads[r_cur];
          automatic logic [AddrW-1:0] addr = rb.addr + AddrW'(rb.beat << BeatShift);
          automatic logic [1:0] resp = 2'b00;
          if (err_rd && in_error_range(addr)) resp = err_resp;
          if (rb.err_beat >= 0 && int'(rb.beat) >= rb.err_beat) resp = rb.err_resp;
          if (r_last_id >= 0 && r_last_id != int'(rb.id)) id_switches++;
          r_last_id = int'(rb.id);
          rvalid_o <= 1'b1;
          rid_o    <= rb.id;
          rdata_o  <= (resp == 2'b00) ? read_beat(addr) : {(DataW / 32){32'hDEAD_BEEF}};
          rresp_o  <= resp;
          rlast_o  <= (rb.beat == rb.len - 1);
        end else begin
          r_cur = -1;
        end
      end
      arready_o <= (reads.size() < MaxReads) && chance(ar_ready_pct);

      // Write addresses and data
      if (awvalid_i && awready_o) begin
        automatic burst_t b;
        check_burst(awaddr_i, awlen_i, awsize_i, awburst_i, "write");
        if (int'(awlen_i) + 1 > MaxWriteBeats) begin
          protocol_errors++;
          $error("%m: write burst at %h of %0d beats", awaddr_i, int'(awlen_i) + 1);
        end
        if (int'(awid_i) == cov_id) cov_burst(awaddr_i, int'(awlen_i) + 1);
        wr_bursts++;
        b.id       = awid_i;
        b.addr     = awaddr_i;
        b.len      = int'(awlen_i) + 1;
        b.due      = 0;
        b.err_beat = (wr_bursts == wr_err_nth) ? 0 : -1;
        b.err_resp = nth_resp;
        b.beat     = 0;
        if (wr_err_id == int'(awid_i)) begin
          b.err_beat = 0;
          b.err_resp = id_resp;
          wr_err_id  = -1;
        end
        if (!aw_id_mask[awid_i]) begin
          protocol_errors++;
          $error("%m: write burst with AWID %0d", awid_i);
        end
        wr_bursts_id[awid_i]++;
        wr_len_id[awid_i] = int'(awlen_i) + 1;
        writes.push_back(b);
        if (writes.size() > max_writes_seen) max_writes_seen = writes.size();
      end
      if (wvalid_i && wready_o) begin
        automatic wbeat_t w;
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        wbeats.push_back(w);
      end
      if (writes.size() != 0 && wbeats.size() != 0) begin
        automatic wbeat_t w = wbeats.pop_front();
        automatic logic [AddrW-1:0] addr = writes[0].addr + AddrW'(w_beat << BeatShift);
        automatic logic [1:0] resp = 2'b00;
        if (err_wr && in_error_range(addr)) resp = err_resp;
        if (writes[0].err_beat >= 0) resp = writes[0].err_resp;
        if (resp == 2'b00) begin
          automatic beat_t old = read_beat(addr);
          for (int b = 0; b < DataW / 8; b++) begin
            if (w.strb[b]) old[8*b+:8] = w.data[8*b+:8];
          end
          write_beat(addr, old);
        end else if (w_resp == 2'b00) begin
          w_resp = resp;
        end
        wr_beats++;
        if (w.last != (w_beat == writes[0].len - 1)) begin
          protocol_errors++;
          $error("%m: WLAST on beat %0d of a %0d-beat burst", w_beat, writes[0].len);
        end
        if (w_beat == writes[0].len - 1) begin
          automatic bresp_t r;
          r.id   = writes[0].id;
          r.resp = w_resp;
          r.due  = cycle + wr_latency;
          bresps.push_back(r);
          void'(writes.pop_front());
          w_beat = 0;
          w_resp = 2'b00;
        end else begin
          w_beat++;
        end
      end
      awready_o <= (writes.size() < MaxWrites) && chance(aw_ready_pct);
      wready_o  <= (wbeats.size() < 16) && chance(w_ready_pct);

      // Write responses
      if (bvalid_o && bready_i) begin
        b_count_id[bid_o]++;
        if (int'(bid_o) == cov_id) cov_unanswered--;
        bresps.delete(b_cur);
        b_cur = -1;
      end
      if (!(bvalid_o && !bready_i)) begin
        bvalid_o <= 1'b0;
        b_cur = pick_bresp();
        if (b_cur >= 0 && chance(b_valid_pct)) begin
          bvalid_o <= 1'b1;
          bid_o    <= bresps[b_cur].id;
          bresp_o  <= bresps[b_cur].resp;
        end else begin
          b_cur = -1;
        end
      end
    end
  end

endmodule
