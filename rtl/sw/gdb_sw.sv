// -----------------------------------------------------------------------------
// gdb_sw.sv : channel switch onto the feeder bins
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_sw
  import gdb_pkg::*;
  import gdb_sw_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // Only the enable and role of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_cfg_t    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        beat_valid_i,
    input  gdb_beat_t   beat_i,
    input  gdb_tbl_wr_t tbl_i,
    output logic        out_valid_o,
    output gdb_pair_t   out_o,
    output gdb_sw_evt_t evt_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumLanes = NumPipes;
  localparam int unsigned NumParts = 2;
  localparam int unsigned RamW = $bits(gdb_cplx18_t);
  localparam int unsigned IdleLimit = StepCycles;
  localparam int unsigned IdleW = $clog2(IdleLimit + 1);
  localparam int unsigned LastTraffic = NumTrafficBeats - 1;

  // Close events are held back so that the reader starts after the last
  // write of the step has reached the buffer (gain pipeline of three stages).
  localparam int unsigned CloseDelay = 2;

  logic run;
  assign run = cfg_i.enable && (cfg_i.role == RoleTail);

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic beat_valid_q;
  gdb_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= run && beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_q <= beat_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Step tracking
  // ---------------------------------------------------------------------------
  // A step is closed by its beat 1,023, by any later beat of the step, by the
  // first beat of another step, or after a step of idle cycles. The second
  // close of a cycle is deferred by one cycle.
  logic open_d, open_q;
  logic closed_d, closed_q;
  logic defer_d, defer_q;
  logic half_d, half_q;
  logic bank_d, bank_q;
  logic cal_d, cal_q;
  logic start_d, start_q;
  logic [CascFrameW-1:0] frame_d, frame_q;
  logic [StepW-1:0] step_d, step_q;
  logic [BeatW-1:0] last_beat_d, last_beat_q;
  logic [IdleW-1:0] idle_d, idle_q;

  logic same_step;
  logic new_step;
  logic end_beat;
  logic traffic;
  logic write;
  logic beat_half;
  logic close_valid;
  gdb_sw_step_t close_step;
  gdb_sw_step_t open_step;
  gdb_sw_step_t next_step;

  assign same_step = open_q && (beat_q.tag.frame == frame_q) && (beat_q.tag.step == step_q) &&
                     (beat_q.tag.beat > last_beat_q);
  assign new_step = beat_valid_q && !same_step;
  assign end_beat = beat_q.tag.beat >= BeatW'(LastTraffic);
  assign traffic = beat_q.tag.beat < BeatW'(NumTrafficBeats);

  // Late traffic beats of a step closed on idle are dropped, because the
  // reader may already be reading their half. A beat held in the first
  // disabled cycle is dropped too, because the half it would open is not
  // cleared then.
  assign write = run && beat_valid_q && traffic && !(same_step && closed_q);
  assign beat_half = new_step ? !half_q : half_q;

  assign open_step = '{
          half: half_q,
          bank: bank_q,
          tag: '{cal: cal_q, start: start_q, frame: FrameW'(frame_q), step: step_q}
      };
  assign next_step = '{
          half: !half_q,
          bank: beat_q.tag.bank,
          tag: '{
              cal: beat_q.tag.cal,
              start: beat_q.start,
              frame: FrameW'(beat_q.tag.frame),
              step: beat_q.tag.step
          }
      };

  always_comb begin
    open_d      = open_q;
    closed_d    = closed_q;
    defer_d     = 1'b0;
    half_d      = half_q;
    bank_d      = bank_q;
    cal_d       = cal_q;
    start_d     = start_q;
    frame_d     = frame_q;
    step_d      = step_q;
    last_beat_d = last_beat_q;
    idle_d      = idle_q;
    close_valid = 1'b0;
    close_step  = open_step;

    if (defer_q) begin
      close_valid = 1'b1;
    end

    if (new_step) begin
      if (open_q && !closed_q) begin
        close_valid = 1'b1;
      end
      open_d      = 1'b1;
      half_d      = !half_q;
      bank_d      = beat_q.tag.bank;
      cal_d       = beat_q.tag.cal;
      start_d     = beat_q.start;
      frame_d     = beat_q.tag.frame;
      step_d      = beat_q.tag.step;
      last_beat_d = beat_q.tag.beat;
      idle_d      = '0;
      closed_d    = end_beat;
      if (end_beat) begin
        if (close_valid) begin
          defer_d = 1'b1;
        end else begin
          close_valid = 1'b1;
          close_step  = next_step;
        end
      end
    end else if (beat_valid_q) begin
      last_beat_d = beat_q.tag.beat;
      start_d     = start_q || beat_q.start;
      idle_d      = '0;
      if (end_beat && !closed_q) begin
        closed_d    = 1'b1;
        close_valid = 1'b1;
        close_step.tag.start = start_q || beat_q.start;
      end
    end else if (open_q && !closed_q) begin
      idle_d = idle_q + 1'b1;
      if (idle_q == IdleW'(IdleLimit - 1)) begin
        closed_d    = 1'b1;
        close_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      closed_q    <= 1'b0;
      defer_q     <= 1'b0;
      half_q      <= 1'b0;
      bank_q      <= 1'b0;
      cal_q       <= 1'b0;
      start_q     <= 1'b0;
      frame_q     <= '0;
      step_q      <= '0;
      last_beat_q <= '0;
      idle_q      <= '0;
    end else if (!run) begin
      open_q   <= 1'b0;
      closed_q <= 1'b0;
      defer_q  <= 1'b0;
      idle_q   <= '0;
    end else begin
      open_q      <= open_d;
      closed_q    <= closed_d;
      defer_q     <= defer_d;
      half_q      <= half_d;
      bank_q      <= bank_d;
      cal_q       <= cal_d;
      start_q     <= start_d;
      frame_q     <= frame_d;
      step_q      <= step_d;
      last_beat_q <= last_beat_d;
      idle_q      <= idle_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain and parity sign, one pipeline per lane
  // ---------------------------------------------------------------------------
  gdb_sw_wr_t [NumLanes-1:0] lane_wr;
  logic [NumLanes-1:0][1:0] lane_sat;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    gdb_sw_gain u_gain (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (write && beat_q.map[l].valid),
        .half_i  (beat_half),
        .bin_i   (beat_q.map[l].bin),
        .negate_i(beat_q.map[l].bin[0] && beat_q.tag.step[0]),
        .gain_i  (beat_q.map[l].gain),
        .data_i  (beat_q.data[l]),
        .wr_o    (lane_wr[l]),
        .sat_o   (lane_sat[l])
    );
  end

  gdb_sw_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q.sat <= 3'(lane_sat[0]) + 3'(lane_sat[1]);
    end
  end

  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // Close delay and pending close
  // ---------------------------------------------------------------------------
  logic [CloseDelay-1:0] close_valid_q;
  gdb_sw_step_t [CloseDelay-1:0] close_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= '0;
    end else if (!run) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[CloseDelay-2:0], close_valid};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_step_q <= '0;
    end else begin
      close_step_q[0] <= close_step;
      for (int unsigned d = 1; d < CloseDelay; d++) begin
        close_step_q[d] <= close_step_q[d-1];
      end
    end
  end

  logic close_in;
  gdb_sw_step_t close_in_step;

  assign close_in      = close_valid_q[CloseDelay-1];
  assign close_in_step = close_step_q[CloseDelay-1];

  // ---------------------------------------------------------------------------
  // Reader sequence
  // ---------------------------------------------------------------------------
  logic rd_busy_q;
  logic [SwAddrW-1:0] rd_count_q;
  gdb_sw_step_t rd_step_q;
  logic pend_q;
  gdb_sw_step_t pend_step_q;

  logic rd_last;
  logic rd_free;
  logic rd_load;
  gdb_sw_step_t rd_load_step;

  assign rd_last      = rd_busy_q && (rd_count_q == '1);
  assign rd_free      = !rd_busy_q || rd_last;
  assign rd_load      = rd_free && (pend_q || close_in);
  assign rd_load_step = pend_q ? pend_step_q : close_in_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      rd_count_q <= '0;
      pend_q     <= 1'b0;
    end else if (!run) begin
      rd_busy_q  <= 1'b0;
      rd_count_q <= '0;
      pend_q     <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_busy_q  <= 1'b1;
        rd_count_q <= '0;
      end else if (rd_busy_q) begin
        rd_busy_q  <= !rd_last;
        rd_count_q <= rd_count_q + 1'b1;
      end
      if (close_in && !(rd_free && !pend_q)) begin
        pend_q <= 1'b1;
      end else if (rd_load) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q   <= '0;
      pend_step_q <= '0;
    end else begin
      if (rd_load) begin
        rd_step_q <= rd_load_step;
      end
      if (close_in && !(rd_free && !pend_q)) begin
        pend_step_q <= close_in_step;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin table lookup
  // ---------------------------------------------------------------------------
  gdb_sw_bin_t [NumParts-1:0] lookup;
  logic lookup_valid_q;
  logic [SwAddrW-1:0] lookup_addr_q;
  logic lookup_half_q;
  gdb_stag_t lookup_tag_q;

  gdb_sw_tbl u_tbl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tbl_i     (tbl_i),
      .rd_en_i   (rd_busy_q),
      .rd_bank_i (rd_step_q.bank),
      .rd_addr_i (bitrev_half_bin(rd_count_q)),
      .rd_entry_o(lookup)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_half_q  <= 1'b0;
    end else begin
      lookup_valid_q <= run && rd_busy_q;
      if (rd_busy_q) begin
        lookup_half_q <= rd_step_q.half;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_busy_q) begin
      lookup_addr_q <= rd_count_q;
      lookup_tag_q  <= rd_step_q.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Switch buffer, [half][lane][bin bit 10]
  // ---------------------------------------------------------------------------
  logic [NumHalves-1:0][NumLanes-1:0][NumParts-1:0] ram_rd;
  logic [NumHalves-1:0][NumLanes-1:0][NumParts-1:0] ram_wr;
  logic [RamW-1:0] ram_rdata[NumHalves][NumLanes][NumParts];

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    for (genvar l = 0; l < NumLanes; l++) begin : g_buf_lane
      for (genvar p = 0; p < NumParts; p++) begin : g_part
        assign ram_wr[h][l][p] = lane_wr[l].valid && (lane_wr[l].half == h) &&
                                 (lane_wr[l].bin[BinW-1] == p);
        assign ram_rd[h][l][p] = lookup_valid_q && (lookup_half_q == h) &&
                                 lookup[p].valid && (lookup[p].lane == l);

        gdb_ram_sp #(
            .Depth(SwHalfBins),
            .Width(RamW)
        ) u_ram (
            .clk_i(clk_i),
            .req_i(ram_wr[h][l][p] || ram_rd[h][l][p]),
            .we_i(ram_wr[h][l][p]),
            .addr_i(ram_wr[h][l][p] ? lane_wr[l].bin[SwAddrW-1:0] : bitrev_half_bin(lookup_addr_q)),
            .wdata_i(lane_wr[l].data),
            .rdata_o(ram_rdata[h][l][p])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Written flags, one per buffer word
  // ---------------------------------------------------------------------------
  // A bin must read zero unless its own lane wrote it in the step, so the
  // flags of a half are cleared when a step opens there.
  logic [NumHalves-1:0] flag_clear;
  logic [NumHalves-1:0][NumLanes-1:0][NumParts-1:0][SwHalfBins-1:0] written_q;
  logic [NumParts-1:0] lookup_written;
  logic [NumParts-1:0] data_written_q;

  for (genvar h = 0; h < NumHalves; h++) begin : g_flag_half
    assign flag_clear[h] = run && new_step && (beat_half == h);

    for (genvar l = 0; l < NumLanes; l++) begin : g_flag_lane
      for (genvar p = 0; p < NumParts; p++) begin : g_flag_part
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            written_q[h][l][p] <= '0;
          end else if (flag_clear[h]) begin
            written_q[h][l][p] <= '0;
          end else if (ram_wr[h][l][p]) begin
            written_q[h][l][p][lane_wr[l].bin[SwAddrW-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumParts; p++) begin : g_flag_read
    assign lookup_written[p] = written_q[lookup_half_q][lookup[p].lane][p][bitrev_half_bin(
        lookup_addr_q
    )];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_written_q <= '0;
    end else if (lookup_valid_q) begin
      data_written_q <= lookup_written;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data select and output
  // ---------------------------------------------------------------------------
  logic data_valid_q;
  logic [SwAddrW-1:0] data_index_q;
  logic data_half_q;
  gdb_stag_t data_tag_q;
  gdb_sw_bin_t [NumParts-1:0] data_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_half_q  <= 1'b0;
      data_entry_q <= '0;
    end else begin
      data_valid_q <= run && lookup_valid_q;
      if (lookup_valid_q) begin
        data_half_q  <= lookup_half_q;
        data_entry_q <= lookup;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      data_index_q <= lookup_addr_q;
      data_tag_q   <= lookup_tag_q;
    end
  end

  gdb_cplx18_t [NumParts-1:0] bin_data;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      bin_data[p] = '0;
      if (data_entry_q[p].valid && data_written_q[p]) begin
        bin_data[p] = ram_rdata[data_half_q][data_entry_q[p].lane][p];
      end
    end
  end

  logic out_valid_q;
  gdb_pair_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= run && data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      out_q.tag   <= data_tag_q;
      out_q.index <= data_index_q;
      out_q.data  <= bin_data;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(OutKnown, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `GDB_ASSERT(BeatInRange, beat_valid_q |-> beat_q.tag.beat < BeatW'(NumBeats), clk_i, rst_ni)

  `GDB_ASSERT(NoRamConflict, (ram_wr & ram_rd) == '0, clk_i, rst_ni)

  // Slot writes at most once per step, in slot order
  // verilog_format: off
  `GDB_ASSERT(BeatOrder,
              beat_valid_q && open_q && (beat_q.tag.frame == frame_q) && (beat_q.tag.step == step_q)
                  |-> beat_q.tag.beat > last_beat_q,
              clk_i, rst_ni)
  // verilog_format: on

  // Reads of one step and writes of the next sit in different halves
  for (genvar l = 0; l < NumLanes; l++) begin : g_half_check
    `GDB_ASSERT(ReadWriteHalves,
                lookup_valid_q && lane_wr[l].valid |-> lane_wr[l].half != lookup_half_q, clk_i,
                rst_ni)
  end

  // Flags of a half are never cleared under its reader or its writer
  `GDB_ASSERT(NoClearUnderRead, lookup_valid_q |-> !flag_clear[lookup_half_q], clk_i, rst_ni)
  for (genvar l = 0; l < NumLanes; l++) begin : g_clear_check
    `GDB_ASSERT(NoClearUnderWrite, lane_wr[l].valid |-> !flag_clear[lane_wr[l].half], clk_i, rst_ni)
  end

  `GDB_ASSERT(CloseNotLost, close_in |-> !(pend_q && !rd_free), clk_i, rst_ni)
  `GDB_ASSERT(OneCloseAtOnce, !(defer_q && new_step && open_q && !closed_q), clk_i, rst_ni)
  `GDB_ASSERT(OutIndexInOrder,
              out_valid_o && (out_o.index != '1) && run |=> out_valid_o && (out_o.index == $past
              (out_o.index) + 1'b1), clk_i, rst_ni)
  `GDB_ASSERT(OutStartsAtZero, out_valid_o && !$past(out_valid_o) |-> out_o.index == '0, clk_i,
              rst_ni)

endmodule
