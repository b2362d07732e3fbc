// -----------------------------------------------------------------------------
// gdb_fdly.sv : per-element fine delay between FFT and corner turn
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fdly
  import gdb_pkg::*;
  import gdb_fdly_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   enable_i,
    input  logic          [NumElem-1:0][FdlyW-1:0] fdelay_i,
    // Only the adoption pulse and the set are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_cal_evt_t                           cal_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   in_valid_i,
    input  gdb_lane4_t                             in_i,
    output logic                                   out_valid_o,
    output gdb_lane4_t                             out_o,
    output gdb_fdly_evt_t                          evt_o
);

  localparam int unsigned EvtW = $bits(evt_o.sat);

  // A disable drops every sample in flight and keeps both delay sets
  logic flush;
  assign flush = !enable_i;

  // ---------------------------------------------------------------------------
  // Fine delay sets
  // ---------------------------------------------------------------------------
  logic [1:0][NumElem-1:0][FdlyW-1:0] set_q;

  // cal_i.set already names the new set in the cycle of adopted, so the
  // standby delays are copied into the set that the next frame uses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
    end else if (cal_i.adopted) begin
      set_q[cal_i.set] <= fdelay_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotators
  // ---------------------------------------------------------------------------
  logic [SubW-1:0] sub;
  logic [NumElem-1:0][FdlyW-1:0] active;
  logic [NumGroups-1:0][FdlyW-1:0] delay;
  logic [NumGroups-1:0][ClipW-1:0] clip;
  gdb_cplx18_t [NumGroups-1:0] rot_data;

  assign sub    = bitrev_sub(in_i.index);
  assign active = set_q[in_i.tag.cal];

  for (genvar g = 0; g < NumGroups; g++) begin : g_lane
    assign delay[g] = active[g*ElemPerGroup+int'(in_i.elem)];

    gdb_fdly_rot u_rot (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (flush),
        .in_valid_i(in_valid_i),
        .in_sub_i  (sub),
        .in_delay_i(delay[g]),
        .in_data_i (in_i.data[g]),
        .out_data_o(rot_data[g]),
        .clip_o    (clip[g])
    );
  end

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------
  logic [FdlyLat:1] valid_q;
  gdb_stag_t [FdlyLat:1] tag_q;
  logic [FdlyLat:1][ElemW-1:0] elem_q;
  logic [FdlyLat:1][SubW-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FdlyLat-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q   <= '0;
      elem_q  <= '0;
      index_q <= '0;
    end else begin
      tag_q   <= {tag_q[FdlyLat-1:1], in_i.tag};
      elem_q  <= {elem_q[FdlyLat-1:1], in_i.elem};
      index_q <= {index_q[FdlyLat-1:1], in_i.index};
    end
  end

  assign out_valid_o = valid_q[FdlyLat];
  assign out_o.tag   = tag_q[FdlyLat];
  assign out_o.elem  = elem_q[FdlyLat];
  assign out_o.index = index_q[FdlyLat];
  assign out_o.data  = rot_data;

  // ---------------------------------------------------------------------------
  // Saturation events
  // ---------------------------------------------------------------------------
  logic [EvtW-1:0] sat_d, sat_q;

  always_comb begin
    sat_d = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      sat_d += EvtW'(clip[g][0]) + EvtW'(clip[g][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (flush) begin
      sat_q <= '0;
    end else begin
      sat_q <= sat_d;
    end
  end

  assign evt_o.sat = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(SatFits, MaxSatPerCycle < 2 ** EvtW)
  `GDB_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(AdoptedKnown, cal_i.adopted, clk_i, rst_ni)

  // Output order
  `GDB_ASSERT(OutFromInput, out_valid_o |-> $past(in_valid_i, FdlyLat) && out_o.tag == $past
                            (in_i.tag, FdlyLat) && out_o.elem == $past(in_i.elem, FdlyLat)
                            && out_o.index == $past(in_i.index, FdlyLat), clk_i, rst_ni)
  `GDB_ASSERT(InReachesOutput, in_valid_i && enable_i ##1 enable_i [* FdlyLat - 1] |=> out_valid_o,
              clk_i, rst_ni)

  // Set selection and adoption
  logic [FdlyLat:1] tag_cal;
  logic [FdlyLat:1] adopt_hits;

  for (genvar s = 1; s <= FdlyLat; s++) begin : g_tag_cal
    assign tag_cal[s] = tag_q[s].cal;
  end

  assign adopt_hits = valid_q & ~(tag_cal ^{FdlyLat{cal_i.set}});

  `GDB_ASSERT(AdoptToggles, cal_i.adopted == (cal_i.set != $past(cal_i.set)), clk_i, rst_ni)
  `GDB_ASSERT(AdoptNotInFlight,
              cal_i.adopted |-> !(in_valid_i && in_i.tag.cal == cal_i.set) && adopt_hits == '0,
              clk_i, rst_ni)

  // Zero delay passes the sample. Only the most negative code is clamped at
  // a zero delay, and gdb_fft_a never sends it.
  localparam logic signed [AnaW-1:0] MostNegative = {1'b1, {(AnaW - 1) {1'b0}}};
  logic [NumGroups-1:0] zero_in;

  function automatic logic zero_passes(input logic [NumGroups-1:0] zero,
                                       input gdb_cplx18_t [NumGroups-1:0] out,
                                       input gdb_cplx18_t [NumGroups-1:0] in);
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (zero[g] && out[g] != in[g]) return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar g = 0; g < NumGroups; g++) begin : g_lane_check
    logic [$clog2(NumElem)-1:0] element;
    logic [FdlyW-1:0] expect_delay;

    assign element = ($clog2(NumElem))'(g * ElemPerGroup) + ($clog2(NumElem))'(in_i.elem);
    assign expect_delay = in_i.tag.cal ? set_q[1][element] : set_q[0][element];
    assign zero_in[g] = delay[g] == '0 && in_i.data[g].i != MostNegative &&
        in_i.data[g].q != MostNegative;

    `GDB_ASSERT(SetOfTag, in_valid_i |-> delay[g] == expect_delay, clk_i, rst_ni)
  end

  `GDB_ASSERT(ZeroDelayPasses, out_valid_o |-> zero_passes($past(zero_in, FdlyLat), out_o.data,
                                                           $past(in_i.data, FdlyLat)), clk_i,
              rst_ni)

  `GDB_ASSERT(SatBounded, evt_o.sat <= EvtW'(MaxSatPerCycle), clk_i, rst_ni)
  `GDB_ASSERT(SatOnlyValid, evt_o.sat != '0 |-> out_valid_o, clk_i, rst_ni)

  // Flush on disable
  logic idle;
  assign idle = valid_q == '0 && evt_o.sat == '0;

  `GDB_ASSERT_FLUSH(flush, in_valid_i, idle, idle, clk_i, rst_ni)

endmodule
