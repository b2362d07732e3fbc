// -----------------------------------------------------------------------------
// gdb_tb_lanes.sv : element lane driver of the testbenches
// -----------------------------------------------------------------------------

module gdb_tb_lanes
  import gdb_pkg::*;
#(
    parameter int     PreStrobe    = 5,
    parameter longint FrameSamples = 32768
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  longint                               cycle_i,
    output logic   [NumElem-1:0]                 tvalid_o,
    input  logic   [NumElem-1:0]                 tready_i,
    output logic   [NumElem-1:0][ElemTdataW-1:0] tdata_o,
    output logic   [NumElem-1:0]                 tuser_o
);

  import "DPI-C" function int tb_elem_tdata(
    input int lane,
    input longint n
  );

  // ---------------------------------------------------------------------------
  // Lane state, set by the test through the functions below
  // ---------------------------------------------------------------------------
  // Sample n of a lane is due at base + n * CyclesPerSample + skew plus a
  // random jitter of up to jitter_max cycles, and n counts from -PreStrobe so
  // that the first frame strobe falls on sample 0.
  bit                                   lane_run       [NumElem];
  longint                               lane_n         [NumElem];
  longint                               lane_stop      [NumElem];
  longint                               lane_base      [NumElem];
  longint                               lane_k         [NumElem];
  longint                               lane_due       [NumElem];
  int                                   lane_skew      [NumElem];
  int                                   jitter_max = 0;

  logic   [NumElem-1:0]                 valid_q = '0;
  logic   [NumElem-1:0][ElemTdataW-1:0] data_q = '0;
  logic   [NumElem-1:0]                 user_q = '0;

  assign tvalid_o = valid_q;
  assign tdata_o  = data_q;
  assign tuser_o  = user_q;

  function automatic longint lane_next_due(input int l);
    return lane_base[l] + CyclesPerSample * lane_k[l] + lane_skew[l] +
        longint'($urandom_range(jitter_max, 0));
  endfunction

  function automatic void lanes_start(input int drive_mask, input longint stop_after);
    for (int l = 0; l < NumElem; l++) begin
      lane_run[l] = drive_mask[l];
      lane_n[l] = -longint'(PreStrobe);
      lane_stop[l] = stop_after;
      lane_base[l] = cycle_i + 4;
      lane_k[l] = 0;
      lane_due[l] = lane_next_due(l);
    end
  endfunction

  // Running lanes continue at sample n, as after a gap in the link
  function automatic void lanes_jump(input longint n);
    for (int l = 0; l < NumElem; l++) begin
      lane_n[l] = n;
      lane_base[l] = cycle_i + 4;
      lane_k[l] = 0;
      lane_due[l] = lane_next_due(l);
    end
  endfunction

  function automatic void lanes_halt();
    for (int l = 0; l < NumElem; l++) lane_run[l] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    for (int l = 0; l < NumElem; l++) begin
      bit valid_now;
      valid_now = valid_q[l];
      if (valid_q[l] && tready_i[l] && rst_ni) begin
        valid_now = 1'b0;
        lane_n[l]++;
        lane_k[l]++;
        lane_due[l] = lane_next_due(l);
      end
      if (!lane_run[l] || !rst_ni) begin
        valid_now = 1'b0;
      end else if (!valid_now && cycle_i >= lane_due[l] && lane_n[l] <= lane_stop[l]) begin
        valid_now = 1'b1;
        data_q[l] <= tb_elem_tdata(l, lane_n[l]);
        user_q[l] <= (lane_n[l] >= 0) && (lane_n[l] % FrameSamples == 0);
      end
      valid_q[l] <= valid_now;
    end
  end

endmodule
