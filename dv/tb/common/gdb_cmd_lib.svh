// -----------------------------------------------------------------------------
// gdb_cmd_lib.svh : command ring library for testbenches
// -----------------------------------------------------------------------------
//
// Include inside a module that holds a gdb_axi_mem instance and a gdb_axil_drv
// instance, named u_mem and u_drv, and a clock clk_i, unless GDB_LIB_MEM,
// GDB_LIB_DRV and GDB_LIB_CLK are defined before the include. The cmd_desc_* functions build descriptors, and
// cmd_post writes one into the ring in memory and advances RING_PROD the way
// driver software would. cmd_wait polls the status word in memory and
// RING_CONS until the chip has written it back, and cmd_run does both and
// checks the status. Failures are reported with $error and counted in
// cmd_lib_errors. Register offsets are GDB_REG_* and status codes GDB_ST_*.

`ifndef GDB_CMD_LIB_SVH
`define GDB_CMD_LIB_SVH

`ifndef GDB_LIB_MEM
`define GDB_LIB_MEM u_mem
`endif
`ifndef GDB_LIB_DRV
`define GDB_LIB_DRV u_drv
`endif
`ifndef GDB_LIB_CLK
`define GDB_LIB_CLK clk_i
`endif

// -----------------------------------------------------------------------------
// Registers, opcodes and status codes
// -----------------------------------------------------------------------------
localparam logic [11:0] GDB_REG_ID            = 12'h000;
localparam logic [11:0] GDB_REG_VERSION       = 12'h004;
localparam logic [11:0] GDB_REG_CTRL          = 12'h008;
localparam logic [11:0] GDB_REG_STATUS        = 12'h00C;
localparam logic [11:0] GDB_REG_RING_BASE     = 12'h010;
localparam logic [11:0] GDB_REG_RING_SIZE     = 12'h014;
localparam logic [11:0] GDB_REG_RING_PROD     = 12'h018;
localparam logic [11:0] GDB_REG_RING_CONS     = 12'h01C;
localparam logic [11:0] GDB_REG_IRQ_STATUS    = 12'h020;
localparam logic [11:0] GDB_REG_IRQ_ENABLE    = 12'h024;
localparam logic [11:0] GDB_REG_FRAME_COUNT   = 12'h028;
localparam logic [11:0] GDB_REG_FRAME_PRESET  = 12'h02C;
localparam logic [11:0] GDB_REG_COMMIT_STATUS = 12'h030;
localparam logic [11:0] GDB_REG_COMMIT_FRAME  = 12'h034;
localparam logic [11:0] GDB_REG_CHAIN         = 12'h038;
localparam logic [11:0] GDB_REG_HOP_LATENCY   = 12'h03C;
localparam logic [11:0] GDB_REG_FFT_A_SCALE   = 12'h040;
localparam logic [11:0] GDB_REG_FFT_S_SCALE   = 12'h044;
localparam logic [11:0] GDB_REG_LANE_ENABLE   = 12'h048;
localparam logic [11:0] GDB_REG_ECC_INJECT    = 12'h04C;
localparam logic [11:0] GDB_REG_BANK_VALID    = 12'h050;
localparam logic [11:0] GDB_REG_WGT_ERR_LOG   = 12'h054;
localparam logic [11:0] GDB_REG_MAP_ERR_LOG   = 12'h058;
localparam logic [11:0] GDB_REG_RING_ERR_ADDR = 12'h05C;
localparam logic [11:0] GDB_REG_ELEM_GAIN     = 12'h080;
localparam logic [11:0] GDB_REG_ELEM_DELAY    = 12'h0C0;
localparam logic [11:0] GDB_REG_COUNTER       = 12'h100;

localparam logic [7:0] GDB_OP_CHAIN  = 8'h01;
localparam logic [7:0] GDB_OP_PFB    = 8'h02;
localparam logic [7:0] GDB_OP_WLOAD  = 8'h03;
localparam logic [7:0] GDB_OP_MAP    = 8'h04;
localparam logic [7:0] GDB_OP_COMMIT = 8'h05;
localparam logic [7:0] GDB_OP_MON    = 8'h06;
localparam logic [7:0] GDB_OP_STATS  = 8'h07;

localparam logic [7:0] GDB_ST_PENDING      = 8'h00;
localparam logic [7:0] GDB_ST_OK           = 8'h01;
localparam logic [7:0] GDB_ST_BAD_OPCODE   = 8'h02;
localparam logic [7:0] GDB_ST_BAD_FIELD    = 8'h03;
localparam logic [7:0] GDB_ST_ENABLED      = 8'h04;
localparam logic [7:0] GDB_ST_BANK_BUSY    = 8'h05;
localparam logic [7:0] GDB_ST_BIN_OWNED    = 8'h06;
localparam logic [7:0] GDB_ST_BUS_ERROR    = 8'h07;
localparam logic [7:0] GDB_ST_COMMIT_BUSY  = 8'h08;
localparam logic [7:0] GDB_ST_BANK_ACTIVE  = 8'h09;
localparam logic [7:0] GDB_ST_LATE         = 8'h0A;
localparam logic [7:0] GDB_ST_BANK_INVALID = 8'h0B;
localparam logic [7:0] GDB_ST_SHADOW_ECC   = 8'h0C;
localparam logic [7:0] GDB_ST_UNSUPPORTED  = 8'h0D;
localparam logic [7:0] GDB_ST_RING_ERROR   = 8'h0E;

localparam int unsigned GDB_IRQ_CMD_DONE   = 0;
localparam int unsigned GDB_IRQ_CMD_ERROR  = 1;
localparam int unsigned GDB_IRQ_COMMIT     = 2;
localparam int unsigned GDB_IRQ_CANCEL     = 3;
localparam int unsigned GDB_IRQ_WGT_DED    = 4;
localparam int unsigned GDB_IRQ_MAP_DED    = 5;
localparam int unsigned GDB_IRQ_RING_ERROR = 6;
localparam int unsigned GDB_IRQ_CASC_ERROR = 7;
localparam int unsigned GDB_IRQ_FEED_DROP  = 8;

typedef logic [7:0][31:0] gdb_desc_t;

// -----------------------------------------------------------------------------
// Descriptor builders (word 7, the status word, is zero)
// -----------------------------------------------------------------------------
function automatic gdb_desc_t cmd_desc_chain(input int unsigned position, input int unsigned length,
                                             input int unsigned role);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_CHAIN);
  d[1] = position;
  d[2] = length;
  d[3] = role;
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_pfb(input bit side, input logic [31:0] addr);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_PFB);
  d[1] = 32'(side);
  d[2] = addr;
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_wload(input bit bank, input int unsigned first,
                                             input int unsigned count, input logic [31:0] addr);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_WLOAD);
  d[1] = 32'(bank);
  d[2] = first;
  d[3] = count;
  d[4] = addr;
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_map(input bit bank, input int unsigned slot,
                                           input int unsigned sub, input int unsigned bin,
                                           input int unsigned gain, input bit valid);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_MAP);
  d[1] = 32'(bank);
  d[2] = slot;
  d[3] = sub;
  d[4] = bin;
  d[5] = gain;
  d[6] = 32'(valid);
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_commit(input bit bank, input logic [31:0] frame);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_COMMIT);
  d[1] = 32'(bank);
  d[2] = frame;
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_mon(input int unsigned first, input int unsigned sub,
                                           input int unsigned frames, input logic [31:0] addr);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_MON);
  d[1] = first;
  d[2] = sub;
  d[3] = frames;
  d[4] = addr;
  return d;
endfunction

function automatic gdb_desc_t cmd_desc_stats(input logic [31:0] addr, input bit clear);
  gdb_desc_t d = '0;
  d[0] = 32'(GDB_OP_STATS);
  d[1] = addr;
  d[2] = 32'(clear);
  return d;
endfunction

// -----------------------------------------------------------------------------
// Ring state as software keeps it
// -----------------------------------------------------------------------------
logic [31:0] cmd_ring_base = '0;
int unsigned cmd_ring_size = 0;
int unsigned cmd_ring_prod = 0;
int unsigned cmd_lib_errors = 0;
int unsigned cmd_wait_limit = 2_000_000;

function automatic logic [31:0] cmd_slot_addr(input int unsigned index);
  return cmd_ring_base + 32'(index * 32);
endfunction

// Set base and size; the chip resets both indices
task automatic cmd_ring_init(input logic [31:0] base, input int unsigned size);
  cmd_ring_base = base;
  cmd_ring_size = size;
  cmd_ring_prod = 0;
  `GDB_LIB_DRV.write_check(GDB_REG_RING_BASE, base);
  `GDB_LIB_DRV.write_check(GDB_REG_RING_SIZE, 32'(size));
endtask

// Table words into memory, one 32-bit word per entry
task automatic cmd_load_words(input logic [31:0] addr, input logic [31:0] words[$]);
  foreach (words[i]) `GDB_LIB_MEM.write32(addr + 32'(4 * i), words[i]);
endtask

// Write a descriptor into the next ring slot without advancing RING_PROD
function automatic int unsigned cmd_place(input gdb_desc_t desc);
  int unsigned index = cmd_ring_prod;
  for (int w = 0; w < 8; w++) begin
    `GDB_LIB_MEM.write32(cmd_slot_addr(index) + 32'(4 * w), (w == 7) ? 32'h0 : desc[w]);
  end
  cmd_ring_prod = (cmd_ring_prod + 1) % cmd_ring_size;
  return index;
endfunction

// Hand every placed descriptor to the chip
task automatic cmd_kick();
  `GDB_LIB_DRV.write_check(GDB_REG_RING_PROD, 32'(cmd_ring_prod));
endtask

task automatic cmd_post(input gdb_desc_t desc, output int unsigned index);
  logic [31:0] cons;
  // Leave one slot free, as a full ring would read as empty
  forever begin
    `GDB_LIB_DRV.peek(GDB_REG_RING_CONS, cons);
    if ((cmd_ring_prod + 1) % cmd_ring_size != cons) break;
    repeat (8) @(negedge `GDB_LIB_CLK);
  end
  index = cmd_place(desc);
  cmd_kick();
endtask

// Status word of a slot as last written back (0 while pending)
function automatic logic [31:0] cmd_status_word(input int unsigned index);
  return `GDB_LIB_MEM.read32(cmd_slot_addr(index) + 32'd28);
endfunction

// Wait until the chip has moved RING_CONS past the slot
task automatic cmd_wait(input int unsigned index, output logic [7:0] status,
                        output logic [15:0] detail);
  logic [31:0] cons, word;
  int unsigned waited = 0;
  forever begin
    `GDB_LIB_DRV.peek(GDB_REG_RING_CONS, cons);
    // Consumed once the slot lies outside [cons, prod)
    if (((32'(index) - cons + 32'(cmd_ring_size)) % 32'(cmd_ring_size)) >=
        ((32'(cmd_ring_prod) - cons + 32'(cmd_ring_size)) % 32'(cmd_ring_size))) break;
    waited += 10;
    if (waited > cmd_wait_limit) begin
      cmd_lib_errors++;
      $error("cmd_wait: slot %0d not consumed (RING_CONS %0d)", index, cons);
      break;
    end
    repeat (8) @(negedge `GDB_LIB_CLK);
  end
  word   = cmd_status_word(index);
  status = word[7:0];
  detail = word[31:16];
endtask

// Post, wait and check the status (and the detail unless exp_detail < 0)
task automatic cmd_run(input gdb_desc_t desc, input logic [7:0] exp_status,
                       output logic [15:0] detail, input int exp_detail = -1,
                       input string what = "");
  int unsigned index;
  logic [7:0] status;
  cmd_post(desc, index);
  cmd_wait(index, status, detail);
  if (status !== exp_status || (exp_detail >= 0 && detail !== 16'(exp_detail))) begin
    cmd_lib_errors++;
    $error("cmd_run %s: opcode %h status %h detail %0d, expected %h detail %0d", what,
           desc[0][7:0], status, detail, exp_status, exp_detail);
  end
endtask

`endif
