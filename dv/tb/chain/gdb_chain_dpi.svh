// -----------------------------------------------------------------------------
// gdb_chain_dpi.svh : DPI imports of the chain testbench
// -----------------------------------------------------------------------------

// Setup and tables
import "DPI-C" function void ch_init(input int ntiles, input int seed, input int amp);
import "DPI-C" function int ch_load_pfb(input string user_path, input string feed_path);
import "DPI-C" function int ch_pfb_len(input int side);
import "DPI-C" function int ch_pfb_word(input int side, input int idx);
import "DPI-C" function int ch_wgt_word(input int tile, input int gen, input int idx);

// Tile models and the commit scheduler
import "DPI-C" function void ch_reg(input int tile, input int offset, input int value);
import "DPI-C" function int ch_cmd(input int tile, input int w0, input int w1, input int w2,
                                   input int w3, input int w4, input int w5, input int w6,
                                   input int gen, input int enabled);
import "DPI-C" function int ch_commit(input int tile, input int bank, input int frame,
                                      input longint started);
import "DPI-C" function longint ch_late_step(input int tile, input int frame);
import "DPI-C" function void ch_disable();
import "DPI-C" function void ch_tile_disable(input int tile);
import "DPI-C" function void ch_tile_reset(input int tile);
import "DPI-C" function int ch_commit_status(input int tile);
import "DPI-C" function int ch_commit_frame(input int tile);
import "DPI-C" function int ch_commit_irq(input int tile);
import "DPI-C" function int ch_cal_status(input int tile);
import "DPI-C" function int ch_active_bank(input int tile);
import "DPI-C" function int ch_bank_valid(input int tile);
import "DPI-C" function int ch_chain(input int tile);
import "DPI-C" function longint ch_swaps(input int tile);
import "DPI-C" function longint ch_announced_steps();
import "DPI-C" function longint ch_counter(input int tile, input int idx);

// Element streams and steps
import "DPI-C" function void ch_acq_start(input int frame0);
import "DPI-C" function longint ch_accept(input int lane, input int tdata, input int tuser);
import "DPI-C" function longint ch_steps_done();
import "DPI-C" function void ch_cut(input int tile, input longint cut_step, input int sent,
                                   input longint rejoin_step);

// Scoreboards
import "DPI-C" function int ch_check_beat(input int k, input int i0, input int q0, input int i1,
                                          input int q1, input int tag_lo, input int tag_hi,
                                          input int last);
import "DPI-C" function int ch_check_feed(input int tdata, input int tuser, input int last);
import "DPI-C" function longint ch_steps_seen(input int k);
import "DPI-C" function longint ch_steps_due(input int k);
import "DPI-C" function longint ch_beats(input int k);
import "DPI-C" function longint ch_feed_samples();
import "DPI-C" function void ch_final_check();
import "DPI-C" function void tb_error();
import "DPI-C" function longint ch_errors();
import "DPI-C" function void ch_error_summary();

// Covariance windows
import "DPI-C" function void ch_cov_slot(input int slot, input int tile, input int lane);
import "DPI-C" function int ch_cov_owner(input int slot);
import "DPI-C" function int ch_cov_lane(input int slot);
import "DPI-C" function int ch_cov_check(input int w0, input int w1, input int w2, input int w3,
                                         input int w4, input int w5, input int w6,
                                         input int busy);
import "DPI-C" function void ch_cov_arm(input int tile, input int first_slot, input int slots,
                                        input int frames);
import "DPI-C" function int ch_cov_state(input int tile);
import "DPI-C" function int ch_cov_status(input int tile);
import "DPI-C" function int ch_cov_samples(input int tile);
import "DPI-C" function int ch_cov_block_len(input int tile);
import "DPI-C" function int ch_cov_byte(input int tile, input int idx);
import "DPI-C" function int ch_cov_bursts(input int tile, input int addr);
import "DPI-C" function int ch_cov_burst_addr(input int tile, input int n);
import "DPI-C" function int ch_cov_burst_beats(input int tile, input int n);
