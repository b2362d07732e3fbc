// -----------------------------------------------------------------------------
// gdb_cmd_ring.sv : descriptor fetch, status write-back, consumer index
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_ring
  import gdb_pkg::*;
(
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

    // Descriptor read, ring ID
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [AxiAddrW-1:0] ar_addr_o,
    input  logic                r_valid_i,
    output logic                r_ready_o,
    input  logic [AxiDataW-1:0] r_data_i,
    // SLVERR and DECERR both set bit 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         1:0] r_resp_i,
    input  logic                r_last_i,

    // Status write-back
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [AxiAddrW-1:0] aw_addr_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    input  logic                b_valid_i,
    output logic                b_ready_o,
    input  logic [         1:0] b_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

  typedef enum logic [2:0] {
    Idle,
    ReadAddr,
    ReadData,
    Execute,
    WriteBack,
    WriteResp
  } state_e;

  state_e              state_q;
  logic   [15:0]       cons_q;
  logic   [31:0]       desc_addr_q;
  logic   [ 6:0][31:0] words_q;
  logic beat_q, fetch_error_q;
  logic aw_pending_q, w_pending_q;
  logic [ 7:0] status_q;
  logic [15:0] detail_q;

  logic start, r_fire, last_error;

  assign start = (state_q == Idle) && ready_i && (size_i != '0) && (cons_q != prod_i) && !cfg_wr_i;
  assign r_fire = r_valid_i && r_ready_o;
  assign last_error = fetch_error_q || r_resp_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= Idle;
      cons_q        <= '0;
      desc_addr_q   <= '0;
      words_q       <= '0;
      beat_q        <= 1'b0;
      fetch_error_q <= 1'b0;
      aw_pending_q  <= 1'b0;
      w_pending_q   <= 1'b0;
      status_q      <= '0;
      detail_q      <= '0;
    end else begin
      case (state_q)
        Idle: begin
          if (cfg_wr_i) begin
            cons_q <= '0;
          end else if (start) begin
            desc_addr_q   <= base_i + {11'b0, cons_q, 5'b0};
            beat_q        <= 1'b0;
            fetch_error_q <= 1'b0;
            state_q       <= ReadAddr;
          end
        end

        ReadAddr: begin
          if (ar_ready_i) state_q <= ReadData;
        end

        ReadData: begin
          if (r_fire) begin
            // Word 7, the status word, is not kept
            if (beat_q) begin
              words_q[6:4] <= r_data_i[95:0];
            end else begin
              words_q[3:0] <= r_data_i;
            end
            beat_q <= 1'b1;
            if (r_resp_i[1]) fetch_error_q <= 1'b1;
            if (r_last_i) begin
              if (last_error) begin
                status_q     <= StRingError;
                detail_q     <= '0;
                aw_pending_q <= 1'b1;
                w_pending_q  <= 1'b1;
                state_q      <= WriteBack;
              end else begin
                state_q <= Execute;
              end
            end
          end
        end

        Execute: begin
          if (exec_done_i) begin
            status_q     <= exec_status_i;
            detail_q     <= exec_detail_i;
            aw_pending_q <= 1'b1;
            w_pending_q  <= 1'b1;
            state_q      <= WriteBack;
          end
        end

        WriteBack: begin
          if (aw_ready_i) aw_pending_q <= 1'b0;
          if (w_ready_i) w_pending_q <= 1'b0;
          if ((!aw_pending_q || aw_ready_i) && (!w_pending_q || w_ready_i)) begin
            state_q <= WriteResp;
          end
        end

        WriteResp: begin
          if (b_valid_i) begin
            cons_q  <= (cons_q == size_i - 16'd1) ? '0 : cons_q + 16'd1;
            state_q <= Idle;
          end
        end

        default: state_q <= Idle;
      endcase
    end
  end

  // Descriptor issue to the executor, one cycle after the last beat
  logic exec_start_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_start_q <= 1'b0;
    end else begin
      exec_start_q <= (state_q == ReadData) && r_fire && r_last_i && !last_error;
    end
  end

  assign desc_valid_o = exec_start_q;
  assign desc_o       = words_q;

  // AXI4 signals
  assign ar_valid_o   = (state_q == ReadAddr);
  assign ar_addr_o    = desc_addr_q;
  assign r_ready_o    = (state_q == ReadData);
  assign aw_valid_o   = (state_q == WriteBack) && aw_pending_q;
  assign aw_addr_o    = desc_addr_q + 32'd16;
  assign w_valid_o    = (state_q == WriteBack) && w_pending_q;
  assign w_data_o     = {detail_q, 8'b0, status_q, 96'b0};
  assign w_strb_o     = 16'hF000;
  assign b_ready_o    = (state_q == WriteResp);

  // Events
  logic b_fire, b_error;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_error = b_resp_i[1];

  assign cmd_done_o = b_fire && !b_error;
  assign cmd_error_o = b_fire && !b_error && (status_q != StOk);
  assign ring_error_o      = (b_fire && b_error) ||
                             ((state_q == ReadData) && r_fire && r_last_i && last_error);
  assign ring_error_addr_o = desc_addr_q;

  assign cons_o = cons_q;
  assign busy_o = (state_q != Idle);

  `GDB_ASSERT(TwoBeatDescriptor, r_fire && beat_q |-> r_last_i, clk_i, rst_ni)
  `GDB_ASSERT(NoBeatBeforeAddr, r_valid_i |-> state_q == ReadData, clk_i, rst_ni)

endmodule
