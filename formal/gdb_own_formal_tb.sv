// -----------------------------------------------------------------------------
// gdb_own_formal_tb.sv : random map and load drive for the ownership harness
// -----------------------------------------------------------------------------

module gdb_own_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Commands = 600;
  localparam int unsigned ShadowAddrW = $clog2(NumTraffic);
  localparam int unsigned PoolSlots = 6;
  localparam int unsigned PoolBins = 5;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 desc_valid;
  logic [         6:0][           31:0] desc;
  logic                                 enabled;
  logic                                 active_bank;
  logic                                 ar_ready;
  logic                                 r_valid;
  logic [AxiDataW-1:0]                  r_data;
  logic [         1:0]                  r_resp;
  logic                                 r_last;
  logic                                 watch_bank;
  logic [         1:0][ShadowAddrW-1:0] watch_slot;
  logic [    BinW-1:0]                  watch_bin;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdb_own_formal u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .desc_valid_i    (desc_valid),
      .desc_i          (desc),
      .enabled_i       (enabled),
      .active_bank_i   (active_bank),
      .commit_pending_i(1'b0),
      .commit_late_i   (1'b0),
      .bank_sealed_i   (2'b00),
      .hop_latency_i   ('0),
      .mon_busy_i      (1'b0),
      .stats_resp_i    (1'b0),
      .stats_err_i     (1'b0),
      .ar_ready_i      (ar_ready),
      .r_valid_i       (r_valid),
      .r_data_i        (r_data),
      .r_resp_i        (r_resp),
      .r_last_i        (r_last),
      .watch_bank_i    (watch_bank),
      .watch_slot_i    (watch_slot),
      .watch_bin_i     (watch_bin)
  );

  // ---------------------------------------------------------------------------
  // Table reads: bursts answered in order, one error beat in twelve
  // ---------------------------------------------------------------------------
  int unsigned burst_len[$];
  int unsigned beat_index = 0;

  always_ff @(posedge clk) begin
    if (u_harness.ar_valid && ar_ready) begin
      burst_len.push_back(int'(u_harness.ar_len) + 1);
    end
    if (r_valid && u_harness.r_ready) begin
      if (r_last) begin
        void'(burst_len.pop_front());
        beat_index <= 0;
      end else begin
        beat_index <= beat_index + 1;
      end
    end
  end

  initial begin
    ar_ready = 1'b0;
    r_valid  = 1'b0;
    r_data   = '0;
    r_resp   = 2'b00;
    r_last   = 1'b0;
    forever begin
      @(negedge clk);
      ar_ready = ($urandom_range(0, 3) != 0);
      r_valid  = burst_len.size() != 0 && ($urandom_range(0, 3) != 0);
      r_data   = {$urandom, $urandom, $urandom, $urandom};
      r_resp   = ($urandom_range(0, 11) == 0) ? 2'b10 : 2'b00;
      r_last   = burst_len.size() != 0 && beat_index == burst_len[0] - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Maps over a few slots and bins, loads and refusals
  // ---------------------------------------------------------------------------
  logic [PoolSlots-1:0][SlotW-1:0] slot_pool;
  logic [PoolBins-1:0][BinW-1:0] bin_pool;
  int unsigned status_count[256];

  always_ff @(posedge clk) begin
    if (rst_n && u_harness.exec_done) begin
      status_count[u_harness.status]++;
    end
  end

  task automatic send(input logic [6:0][31:0] words);
    @(negedge clk);
    while (u_harness.u_exec.state_q != 4'd0) @(negedge clk);
    desc_valid = 1'b1;
    desc       = words;
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  initial begin
    logic [6:0][31:0] words;
    logic bank;
    rst_n       = 1'b0;
    desc_valid  = 1'b0;
    desc        = '0;
    enabled     = 1'b0;
    active_bank = 1'b0;
    watch_bank  = 1'($urandom_range(0, 1));
    for (int unsigned s = 0; s < PoolSlots; s++) begin
      slot_pool[s] = SlotW'($urandom_range(0, NumTraffic - 1));
    end
    slot_pool[1] = slot_pool[0] ^ SlotW'(1);
    for (int unsigned b = 0; b < PoolBins; b++) begin
      bin_pool[b] = BinW'($urandom_range(0, FeedK - 1));
    end
    watch_slot[0] = ShadowAddrW'(slot_pool[0]);
    watch_slot[1] = ShadowAddrW'(slot_pool[$urandom_range(1, PoolSlots-1)]);
    if (watch_slot[1] == watch_slot[0]) watch_slot[1] = watch_slot[0] ^ ShadowAddrW'(1);
    watch_bin = bin_pool[$urandom_range(0, PoolBins-1)];

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (u_harness.ready);

    for (int unsigned n = 0; n < Commands; n++) begin
      words = '0;
      bank  = ($urandom_range(0, 3) != 0) ? watch_bank : !watch_bank;
      if ($urandom_range(0, 9) == 0) begin
        // Weight load of a few slots, often ending in a bus error
        words[0] = 32'(OpWload);
        words[1] = 32'(bank);
        words[2] = 32'(slot_pool[$urandom_range(0, PoolSlots-1)]);
        words[3] = 32'($urandom_range(1, 4));
        words[4] = {$urandom_range(0, 255), 12'h000} | 32'h0001_0000;
      end else begin
        words[0] = 32'(OpMap);
        words[1] = 32'(bank);
        words[2] = ($urandom_range(0, 19) == 0) ? 32'(NumTraffic + $urandom_range(0, 255)) :
            32'(slot_pool[$urandom_range(0, PoolSlots-1)]);
        words[3] = 32'($urandom_range(0, 255));
        words[4] = 32'(bin_pool[$urandom_range(0, PoolBins-1)]);
        words[5] = 32'($urandom_range(0, 65535));
        words[6] = 32'($urandom_range(0, 4) != 0);
      end
      send(words);
    end
    repeat (200) @(negedge clk);

    if (status_count[StOk] == 0 || status_count[StBinOwned] == 0 ||
        status_count[StBusError] == 0) begin
      $fatal(1, "gdb_own_formal_tb: outcomes not all reached (ok %0d, owned %0d, bus error %0d)",
             status_count[StOk], status_count[StBinOwned], status_count[StBusError]);
    end
    $display("gdb_own_formal_tb: %0d commands, %0d ok, %0d refused BIN_OWNED, %0d bus errors",
             Commands, status_count[StOk], status_count[StBinOwned], status_count[StBusError]);
    $finish;
  end

endmodule
