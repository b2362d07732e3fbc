// -----------------------------------------------------------------------------
// gdb_cmd_fetch.sv : table fetch over AXI4 reads
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_fetch
  import gdb_pkg::*;
#(
    parameter int unsigned MaxOutstanding = 4,
    parameter int unsigned FifoBeats      = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command
    input  logic                start_i,
    input  logic                wload_i,
    input  logic                side_i,
    input  logic                bank_i,
    input  logic [AxiAddrW-1:0] addr_i,
    input  logic [        13:0] beats_i,
    input  logic [   SlotW-1:0] first_slot_i,
    output logic                busy_o,
    output logic                done_o,
    output logic                error_o,
    output logic [        12:0] slots_o,

    // AXI4 read address and data, table ID
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [AxiAddrW-1:0] ar_addr_o,
    output logic [         7:0] ar_len_o,
    input  logic                r_valid_i,
    output logic                r_ready_o,
    input  logic [AxiDataW-1:0] r_data_i,
    // SLVERR and DECERR both set bit 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                r_last_i,

    // Weight code injection
    input  logic                inject_i,
    input  logic [WgtCodeW-1:0] inject_mask_i,
    output logic                inject_used_o,

    // Table writes
    output gdb_tbl_wr_t tbl_o
);

  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);
  localparam int unsigned CountW = $clog2(FifoBeats + 1);

  // ---------------------------------------------------------------------------
  // Command state
  // ---------------------------------------------------------------------------
  logic active_q, wload_q, side_q, bank_q, error_q;
  logic [   SlotW-1:0] first_slot_q;
  logic [AxiAddrW-1:0] ar_addr_q;
  logic [        14:0] ar_left_q;
  logic                ar_valid_q;
  logic [         7:0] ar_len_q;
  logic [    OutW-1:0] outstanding_q;
  logic                finish;

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic [         8:0] to_boundary;
  logic [        14:0] burst_beats;
  logic                can_issue;
  logic ar_fire, r_fire, r_last_fire;

  assign to_boundary = 9'd256 - 9'(ar_addr_q[11:4]);
  always_comb begin
    burst_beats = 15'd16;
    if (ar_left_q < burst_beats) burst_beats = ar_left_q;
    if (15'(to_boundary) < burst_beats) burst_beats = 15'(to_boundary);
  end

  assign can_issue   = active_q && !error_q && !ar_valid_q && (ar_left_q != '0) &&
                       (outstanding_q < OutW'(MaxOutstanding));
  assign ar_fire = ar_valid_q && ar_ready_i;
  assign r_fire = r_valid_i && r_ready_o;
  assign r_last_fire = r_fire && r_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_len_q      <= '0;
      ar_addr_q     <= '0;
      ar_left_q     <= '0;
      outstanding_q <= '0;
    end else begin
      if (start_i) begin
        ar_addr_q <= addr_i;
        ar_left_q <= 15'(beats_i);
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
        ar_addr_q  <= ar_addr_q + AxiAddrW'({ar_len_q + 8'd1, 4'b0});
        ar_left_q  <= ar_left_q - 15'(ar_len_q) - 15'd1;
      end else if (can_issue) begin
        ar_valid_q <= 1'b1;
        ar_len_q   <= 8'(burst_beats - 15'd1);
      end
      outstanding_q <= outstanding_q + OutW'(ar_fire) - OutW'(r_last_fire);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  logic fifo_ready, fifo_valid, fifo_pop, push;
  logic [AxiDataW-1:0] fifo_data;
  logic [  CountW-1:0] fifo_count;
  logic                beat_error;

  // Beats after an error are taken and dropped so no burst is left hanging
  assign beat_error = r_resp_i[1];
  assign push       = r_fire && !error_q && !beat_error;

  // RREADY is shared with the ring, so it is a flop set while a beat has room
  logic r_ready_q, error_d;
  logic [CountW-1:0] count_d;

  assign error_d = !start_i && (error_q || (r_fire && beat_error));
  assign count_d = finish ? '0 : fifo_count + CountW'(push) - CountW'(fifo_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= error_d || (count_d < CountW'(FifoBeats));
    end
  end

  assign r_ready_o = r_ready_q;

  gdb_fifo #(
      .Depth(FifoBeats),
      .Width(AxiDataW)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (finish),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (r_data_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Table writer: a slot starts only once all of its beats are buffered, so a
  // bus error never leaves a slot half written
  // ---------------------------------------------------------------------------
  logic unit_q;
  logic [1:0] word_q, beat_q;
  logic [      12:0] slots_q;
  logic [      14:0] coef_q;
  logic [CountW-1:0] unit_beats;
  logic emit, last_word, unit_end, stored;
  logic [31:0] word;
  logic [WgtCodeW-1:0] code, code_out;
  gdb_tbl_wr_t tbl_q;

  assign unit_beats = wload_q ? CountW'(4) : CountW'(1);
  assign emit       = active_q && (unit_q || (fifo_count >= unit_beats));
  assign last_word  = (word_q == 2'd3);
  assign unit_end   = emit && last_word && (!wload_q || beat_q == 2'd3);
  assign fifo_pop   = emit && last_word;
  assign word       = fifo_data[32*word_q+:32];

  // A wload table holds 16 weight words per slot, of which the tile uses NumElem
  assign stored     = !wload_q || ({1'b0, beat_q, word_q} < 5'(NumElem));

  gdb_secded_enc #(
      .DataW(WgtDataW)
  ) u_enc (
      .data_i(word),
      .code_o(code)
  );

  assign code_out = inject_i ? code ^ inject_mask_i : code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q  <= 1'b0;
      word_q  <= '0;
      beat_q  <= '0;
      slots_q <= '0;
      coef_q  <= '0;
      tbl_q   <= '0;
    end else begin
      tbl_q.valid <= 1'b0;
      if (start_i) begin
        unit_q  <= 1'b0;
        word_q  <= '0;
        beat_q  <= '0;
        slots_q <= '0;
        coef_q  <= '0;
      end else if (emit) begin
        unit_q <= !unit_end;
        word_q <= word_q + 2'd1;
        if (last_word) beat_q <= beat_q + 2'd1;
        if (unit_end && wload_q) slots_q <= slots_q + 13'd1;
        coef_q <= coef_q + 15'd1;
        tbl_q.valid <= stored;
        tbl_q.bank <= wload_q && bank_q;
        tbl_q.sweep <= 1'b0;
        if (wload_q) begin
          tbl_q.target <= TblWgt;
          tbl_q.addr   <= TblAddrW'(first_slot_q + SlotW'(slots_q));
          tbl_q.sel    <= TblSelW'({beat_q, word_q});
          tbl_q.data   <= TblDataW'(code_out);
        end else begin
          tbl_q.target <= side_q ? TblPfbS : TblPfbA;
          tbl_q.addr   <= TblAddrW'(coef_q);
          tbl_q.sel    <= '0;
          tbl_q.data   <= TblDataW'(word[CoefW-1:0]);
        end
      end
    end
  end

  assign tbl_o = tbl_q;

  // Only a stored word takes the injection, so a dropped one leaves it armed
  assign inject_used_o = emit && wload_q && stored && inject_i;

  // ---------------------------------------------------------------------------
  // Completion: every request answered and every complete unit written
  // ---------------------------------------------------------------------------
  logic done_q, failed_q;

  assign finish = active_q && !ar_valid_q && outstanding_q == '0 && !unit_q &&
                  (error_q || ar_left_q == '0) &&
                  (fifo_count < unit_beats) && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      wload_q      <= 1'b0;
      side_q       <= 1'b0;
      bank_q       <= 1'b0;
      first_slot_q <= '0;
      error_q      <= 1'b0;
      done_q       <= 1'b0;
      failed_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        active_q     <= 1'b1;
        wload_q      <= wload_i;
        side_q       <= side_i;
        bank_q       <= bank_i;
        first_slot_q <= first_slot_i;
        error_q      <= 1'b0;
      end else begin
        if (r_fire && beat_error) error_q <= 1'b1;
        if (finish) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
          failed_q <= error_q;
        end
      end
    end
  end

  assign busy_o  = active_q;
  assign done_o  = done_q;
  assign error_o = failed_q;
  assign slots_o = slots_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_STABLE_UNTIL_READY(ArStable, ar_valid_o, ar_ready_i, {ar_addr_o, ar_len_o}, clk_i,
                                 rst_ni)
  `GDB_ASSERT(OutstandingBound, outstanding_q <= OutW'(MaxOutstanding), clk_i, rst_ni)
  `GDB_ASSERT(NoLastWithoutBurst, r_last_fire |-> outstanding_q != '0 || ar_fire, clk_i, rst_ni)
  `GDB_ASSERT(No4kCross, ar_valid_o |-> (ar_addr_o[11:0] + {ar_len_o, 4'b0}) < 13'h1000, clk_i,
              rst_ni)
  `GDB_ASSERT(BufferedBeat, emit |-> fifo_valid, clk_i, rst_ni)
  `GDB_ASSERT(PushHasRoom, push |-> fifo_ready, clk_i, rst_ni)
  `GDB_ASSERT(BeatOnlyWhileActive, r_valid_i |-> active_q, clk_i, rst_ni)
  `GDB_ASSERT(RreadyRegistered, $past(rst_ni) |-> r_ready_o == $past
                                (error_d || (count_d < CountW'(FifoBeats))), clk_i, rst_ni)
  `GDB_ASSERT(NoStartWhileBusy, start_i |-> !active_q, clk_i, rst_ni)

endmodule
