// -----------------------------------------------------------------------------
// gdb_tb_dpi.svh : DPI imports of the top testbench
// -----------------------------------------------------------------------------

// Setup and tables
import "DPI-C" function void tb_init(input int position, input int length, input int seed,
                                     input int stim, input int amp);
import "DPI-C" function void tb_model_reset();
import "DPI-C" function void tb_up_chain(input int hop);
import "DPI-C" function int tb_load_pfb(input string user_path, input string feed_path);
import "DPI-C" function void tb_make_weights(input int table_sel, input int kind);
import "DPI-C" function int tb_tbl_len(input int id);
import "DPI-C" function int tb_tbl_word(input int id, input int idx);
import "DPI-C" function int tb_scenario(input string path);
import "DPI-C" function int tb_scen_a_scale();
import "DPI-C" function int tb_scen_s_scale();
import "DPI-C" function int tb_scen_nslots();
import "DPI-C" function int tb_scen_slot(input int i, input int field);
import "DPI-C" function int tb_scen_fdelay(input int e);
import "DPI-C" function void tb_scen_fdelay_models();

// Reference model
import "DPI-C" function void tb_model_reg(input int offset, input int value);
import "DPI-C" function int tb_model_cmd(input int w0, input int w1, input int w2, input int w3,
                                         input int w4, input int w5, input int w6,
                                         input int tbl_id, input int tbl_avail,
                                         input int enabled, input int mirror);
import "DPI-C" function void tb_model_reg_at(input int offset, input int value,
                                             input int acquired, input int frame_count);
import "DPI-C" function int tb_model_cal_status();
import "DPI-C" function longint tb_model_counter(input int idx);
import "DPI-C" function void tb_model_lane_full(input int lane, input longint cycle);
import "DPI-C" function int tb_model_bank_valid();
import "DPI-C" function int tb_model_chain();
import "DPI-C" function int tb_model_active_bank();
import "DPI-C" function int tb_model_next_frame();
import "DPI-C" function int tb_model_preset_pending();
import "DPI-C" function int tb_model_bin_owner(input int bank, input int bin);
import "DPI-C" function int tb_model_hop_latency();
import "DPI-C" function int tb_model_ecc_inject();
import "DPI-C" function int tb_model_shadow_rebuild(input int bank, input int slot);
import "DPI-C" function int tb_model_code_status(input int kind, input int bank, input int slot,
                                                 input int elem);

// Element ports and acquisition
import "DPI-C" function void tb_acq_arm(input int frame0, input int lane_mask);
import "DPI-C" function void tb_acq_lanes(input int lane_mask);
import "DPI-C" function int tb_elem_tdata(input int lane, input longint n);
import "DPI-C" function longint tb_accept(input int lane, input int tdata, input int tuser);
import "DPI-C" function longint tb_steps_done();
import "DPI-C" function int tb_acq_id();
import "DPI-C" function longint tb_lane_count(input int lane);

// Upstream chain
import "DPI-C" function int tb_up_ready(input longint m);
import "DPI-C" function void tb_up_beat(input longint m, input int beat, output int i0,
                                        output int q0, output int i1, output int q1,
                                        output int tag_lo, output int tag_hi);

// Beat timing of the cascade
import "DPI-C" function void tb_casc_timed(input int latency);
import "DPI-C" function void tb_step_seen(input longint m, input longint cycle);
import "DPI-C" function void tb_up_taken(input longint m, input int beat, input longint cycle);
import "DPI-C" function void tb_casc_tick(input longint cycle);

// Scoreboards
import "DPI-C" function int tb_casc_check(input int i0, input int q0, input int i1,
                                          input int q1, input int tag_lo, input int tag_hi,
                                          input int last, input longint cycle);
import "DPI-C" function longint tb_casc_first_cycle(input longint m);
import "DPI-C" function int tb_feed_check(input int tdata, input int tuser, input int last);
import "DPI-C" function void tb_error();
import "DPI-C" function longint tb_errors();
import "DPI-C" function real tb_feed_rms();
import "DPI-C" function real tb_casc_rms();
import "DPI-C" function longint tb_casc_steps();
import "DPI-C" function longint tb_feed_steps();
import "DPI-C" function longint tb_zeroed_steps(input int bin);
import "DPI-C" function longint tb_casc_beats();
import "DPI-C" function longint tb_feed_samples();

// Commit scheduler
import "DPI-C" function int tb_dut_hold(input longint m);
import "DPI-C" function void tb_dut_release();
import "DPI-C" function longint tb_dut_steps();
import "DPI-C" function int tb_step_frame(input longint m);
import "DPI-C" function int tb_model_commit(input int bank, input int frame, input int pos_valid,
                                            input int pos_frame, input int pos_step);
import "DPI-C" function int tb_up_commit(input int bank, input int frame, input int mask);
import "DPI-C" function void tb_model_disable();
import "DPI-C" function void tb_up_fault(input longint m, input int beat, input int kind,
                                         input int xor_lo);
import "DPI-C" function int tb_model_commit_status();
import "DPI-C" function int tb_model_commit_frame();
import "DPI-C" function int tb_model_irq();
import "DPI-C" function int tb_model_degraded();
import "DPI-C" function int tb_model_sealed();
import "DPI-C" function int tb_up_active_bank(input int u);
import "DPI-C" function void tb_pending_flush();
import "DPI-C" function int tb_pending();

// Beamlets at the cascade output
import "DPI-C" function void tb_cap_start(input int first, input int count);
import "DPI-C" function void tb_cap_keep();
import "DPI-C" function longint tb_cap_diff(input int m0, input int m1);
import "DPI-C" function real tb_cap_phase(input int a, input int b, input int m0, input int m1);
import "DPI-C" function real tb_cap_gain_db(input int a, input int b, input int m0,
                                            input int m1);
import "DPI-C" function real tb_cap_level(input int a, input int m0, input int m1);

// Reference tile on the new calibration set
import "DPI-C" function void tb_ref_start();
import "DPI-C" function int tb_ref_seen(input int kind, input int m);
import "DPI-C" function int tb_ref_bad(input int kind, input int m);

// Dumps
import "DPI-C" function void tb_dump_open(input string dir);
import "DPI-C" function void tb_dump_close();
