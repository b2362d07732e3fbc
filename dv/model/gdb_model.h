/* -----------------------------------------------------------------------------
 * gdb_model.h : bit-exact C reference model of the Goderich-DBF datapath
 *
 * Written from the arithmetic and interface documents and gdb_pkg only.
 * Every function is DPI-C friendly: int, unsigned, long long, int arrays and
 * void* handles. Complex arrays are I,Q interleaved (I at even index).
 *
 * Sources: dv/model/gdb_model.c (primitives, FFTs, fine delay, SECDED;
 * self-contained, enough for the FFT unit testbenches) and
 * dv/model/gdb_model_tile.c (tile model, commit scheduler and calibration
 * adoption). Compile every dv/model/gdb_model*.c with -lm.
 * Not thread-safe.
 * -----------------------------------------------------------------------------
 */
#ifndef GDB_MODEL_H
#define GDB_MODEL_H

#include "gdb_dims.h"

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Primitives (fixed-point datapath document, section 1)
 * ------------------------------------------------------------------------- */

/* rnd(a, s): a / 2^s, convergent (ties to even). s = 0 returns a. */
long long gdb_ref_rnd_ll(long long a, int s);
int gdb_ref_rnd(long long a, int s);          /* same, truncated to int */

/* sat(a, w): clamp to +-(2^(w-1)-1); adds 1 to *count when it clamps
 * (count may be NULL; it accumulates, so declare it inout under DPI). */
int gdb_ref_sat(long long a, int w, int *count);

/* S(a, s, w) = sat(rnd(a, s), w). */
int gdb_ref_rs(long long a, int s, int w, int *count);

/* Twiddle factors (fixed-point datapath, section 1.4): analysis e = 0..255, inverse e = 0..1023. */
void gdb_ref_tw_a(int e, int *wi, int *wq);
void gdb_ref_tw_s(int e, int *wi, int *wq);

/* bit reversal helpers */
int gdb_ref_bitrev(int v, int bits);

/* ---------------------------------------------------------------------------
 * Analysis FFT unit (fixed-point datapath, sections 4.2, 4.3)
 *   in_iq : u[r], r = 0..255 natural order, I,Q interleaved.
 *   scale : FFT_A_SCALE[7:0], bit s = shift of stage s.
 *   step  : step number in the frame (only its parity matters).
 *   out_iq: output position order i (bin bitrev8(i)), corrected (negated on
 *           I and Q when bitrev8(i) * step is odd), I,Q interleaved.
 *   returns the number of saturations of every stage and twiddle.
 * Inputs are used as given (the unit normally sees 18-bit values; -131072
 * is accepted and saturates wherever an S() meets it).
 * ------------------------------------------------------------------------- */
int gdb_ref_fft_a(const int in_iq[2 * GDB_USER_K], int scale, int step,
                  int out_iq[2 * GDB_USER_K]);

/* Same transform without the correction, output in position order. */
int gdb_ref_fft_a_raw(const int in_iq[2 * GDB_USER_K], int scale, int out_iq[2 * GDB_USER_K]);

/* ---------------------------------------------------------------------------
 * Fine delay rotation (fixed-point datapath, section 4.4)
 *   xi, xq   : X[k] of natural sub-channel sub (0..GDB_USER_K-1), 18-bit.
 *   fdelay   : signed fine delay, -256..255 (1/256 sample).
 *   zi, zq   : Z[k] = S(X[k] * v, 16, 18).
 *   sat_count: set (not accumulated) to the clamped components, 0..2; may
 *              be NULL.
 * v turns sub-channel c (signed index) by -c * fdelay / (256 K) turns, so a
 * positive fine delay turns positive sub-channels clockwise. fdelay = 0 gives
 * v = (65536, 0) and Z = X. gdb_model_fdly_factor gives v itself, 17-bit
 * I and Q with 16 fraction bits.
 * ------------------------------------------------------------------------- */
void gdb_model_fdly(int32_t xi, int32_t xq, int sub, int fdelay, int32_t *zi, int32_t *zq,
                    int *sat_count);
void gdb_model_fdly_factor(int sub, int fdelay, int *vi, int *vq);

/* ---------------------------------------------------------------------------
 * Inverse FFT unit (fixed-point datapath, section 8.1)
 *   in_iq : V[b], b = 0..2047 natural bin order, I,Q interleaved.
 *   scale : FFT_S_SCALE[10:0].
 *   out_iq: z[n], natural order n = 0..2047.
 *   returns the number of saturations of every stage and twiddle.
 * Twiddle W(0) = 1.0 is applied as the spec writes it (T = product then
 * S(.,16,18)), so an input of -131072 reaching a twiddle saturates there.
 * ------------------------------------------------------------------------- */
int gdb_ref_fft_s(const int in_iq[2 * GDB_FEED_K], int scale, int out_iq[2 * GDB_FEED_K]);

/* ---------------------------------------------------------------------------
 * SECDED Hsiao codes (fixed-point datapath, section 9). data_w = 32 (weight, shadow) or 36 (map).
 * Code word: data in [data_w-1:0], check bits in [data_w+6:data_w].
 * decode returns 0 clean, 1 corrected (data or check bit), 2 uncorrectable;
 * *data receives the corrected data (the raw data bits when uncorrectable).
 * ------------------------------------------------------------------------- */
unsigned long long gdb_ref_secded_encode(unsigned long long data, int data_w);
int gdb_ref_secded_decode(unsigned long long code, int data_w,
                          unsigned long long *data);
/* column of data bit d (7-bit syndrome value) */
int gdb_ref_secded_column(int d);
/* check bits of a data word */
int gdb_ref_secded_check(unsigned long long data, int data_w);

/* ---------------------------------------------------------------------------
 * Tile model (one chip)
 * ------------------------------------------------------------------------- */

/* Counter indices: see the interface document, section 2.3, and gdb_pkg gdb_cnt_e. */
#define GDB_NUM_COUNTERS 48

/* Status codes (gdb_pkg gdb_status_e) */
#define GDB_ST_PENDING      0x00
#define GDB_ST_OK           0x01
#define GDB_ST_BAD_OPCODE   0x02
#define GDB_ST_BAD_FIELD    0x03
#define GDB_ST_ENABLED      0x04
#define GDB_ST_BANK_BUSY    0x05
#define GDB_ST_BIN_OWNED    0x06
#define GDB_ST_BUS_ERROR    0x07
#define GDB_ST_COMMIT_BUSY  0x08
#define GDB_ST_BANK_ACTIVE  0x09
#define GDB_ST_LATE         0x0A
#define GDB_ST_BANK_INVALID 0x0B
#define GDB_ST_SHADOW_ECC   0x0C
#define GDB_ST_UNSUPPORTED  0x0D
#define GDB_ST_RING_ERROR   0x0E
#define GDB_ST_CANCELLED    0x0F
#define GDB_ST_CAL_BUSY     0x13

/* Commit scheduler constants (interface document, section 3.4, and gdb_pkg) */
#define GDB_ANNOUNCE_FIRST_STEP 252 /* head announces in steps 252 to 255 */
#define GDB_COMMIT_DONE_STEPS   2   /* completion at step 2 of the swap frame */
#define GDB_IRQ_COMMIT_DONE     (1u << 2)
#define GDB_IRQ_COMMIT_CANCEL   (1u << 3)
#define GDB_IRQ_CAL_DONE        (1u << 11)
#define GDB_IRQ_CAL_ERROR       (1u << 12)

void *gdb_tile_new(void);
void gdb_tile_free(void *t);
/* dst takes the whole state of src: registers, tables, histories, counters */
void gdb_tile_copy(void *dst, const void *src);

/* State after reset and the reset sweep: weights, maps and shadows zero with
 * valid check bits (zero data has zero check bits) in both banks, bin tables
 * cleared, bank 0 active, BANK_VALID = 3, registers at reset values, chain
 * position 0 of 1 tail, counters zero. The PFB coefficient tables are not
 * reset by the chip; the model sets them to zero. */
void gdb_tile_reset(void *t);

/* AXI4-Lite write (full 32-bit word, all strobes). Modelled: ELEM_GAIN,
 * ELEM_DELAY (values > 64 ignored), ELEM_FDELAY, CAL_FRAME, CAL_ADOPT,
 * LANE_ENABLE, FFT_A_SCALE, FFT_S_SCALE, HOP_LATENCY, ECC_INJECT, FRAME_PRESET,
 * IRQ_STATUS and CTRL (CNT_CLEAR clears every counter, PRESET_ARM, ENABLE).
 * ELEM_GAIN, ELEM_DELAY and ELEM_FDELAY write the standby calibration set,
 * which reaches the datapath only through CAL_ADOPT (see the calibration
 * adoption below). A caller that set gain or delay before gdb_tile_start now
 * writes CAL_ADOPT after them, which adopts at once while disabled. The other
 * registers take effect at the next gdb_tile_step.
 * A CTRL write with ENABLE set marks the tile enabled; one with ENABLE clear
 * after that acts as gdb_tile_disable. */
void gdb_tile_write_reg(void *t, int offset, unsigned value);

/* ---------------------------------------------------------------------------
 * Calibration adoption (interface document 2.5)
 *
 * The tile is enabled from a CTRL write with ENABLE set or from
 * gdb_tile_start or gdb_tile_arm, whichever comes first, until
 * gdb_tile_disable (or a CTRL write with ENABLE clear). It is acquired from
 * the first frame start of an acquisition (gdb_tile_start or
 * gdb_tile_strobe) until gdb_tile_disable or the first overflow that
 * gdb_tile_lane_full reports. FRAME_COUNT is the frame of the step in
 * progress, or of the last frame start (gdb_tile_frame).
 *
 * Frame starts are gdb_tile_start, gdb_tile_strobe and every gdb_tile_step
 * of step 0 after the first. A pending adoption is judged there after the frame number is
 * taken: cancelled when the start takes FRAME_PRESET, adopted with NEXT or
 * when the frame is CAL_FRAME, refused LATE when CAL_FRAME is past, else it
 * stays pending. An adoption copies the standby gain, delay and fine delay
 * of every element into the active set and toggles ACTIVE_SET. Ingress gain
 * and delay come from the active set from sample 0 of that frame, the step's
 * tag carries the set bit (cascade TUSER bit 39, 37 reduced, bit
 * GDB_TAG_HI_BANK + 4 of tags[i*2+1]), and the fine delay of the step is
 * that of the set its tag names.
 *
 * IN_FLIGHT: an adoption while enabled sets it, and it clears at the end of
 * the gdb_tile_step that rotates the first step of the new set, or at
 * gdb_tile_disable. An adoption at a step 0 inside gdb_tile_step is
 * therefore never seen in flight between calls, and one at gdb_tile_start
 * is in flight until the first gdb_tile_step. A caller that needs the
 * chip's window (from the frame start until gdb_fdly emits the first sample
 * of the new set, about one step) must judge CAL_BUSY in that window itself.
 *
 * Readings of the interface document for the calibration adoption:
 *  - CAL_FRAME is taken at the CAL_ADOPT write, so a later CAL_FRAME write
 *    leaves a pending adoption alone. The standby set is copied at the
 *    adoption, so writes between CAL_ADOPT and the frame start are adopted.
 *  - a CAL_BUSY refusal changes only CAL_STATUS[7:0] and raises CAL_ERROR.
 *  - an adoption while disabled never sets IN_FLIGHT.
 *  - a frame start of a new acquisition without a disable (gdb_tile_start
 *    again) judges a pending adoption like any other frame start.
 *  - LATE and CANCELLED outcomes of an adoption count in no counter.
 *  - ELEM_FDELAY of an element past GDB_NE is ignored, as ELEM_GAIN is, and
 *    bits [31:9] are ignored.
 *  - the calibration set mismatch compares paired beats only, never on the
 *    head. Its degraded beats count in 33 on the tail but not in 31, and a
 *    step with a bank and a set mismatch counts both.
 *  - CASC_ERROR (IRQ bit 7) is not modelled, as for the other cascade
 *    errors.
 * ------------------------------------------------------------------------- */

/* CAL_ADOPT judged against the chip's ACQUIRED and FRAME_COUNT at the write,
 * for a caller whose model runs behind the chip: frame starts of the model
 * numbered up to frame_count (32-bit serial compare) are taken as passed
 * before the write, so a pending adoption is first judged at the next one.
 * A frame start that takes FRAME_PRESET ends the skip. Other offsets are
 * written as by gdb_tile_write_reg. */
void gdb_tile_write_reg_at(void *t, int offset, unsigned value, int acquired,
                           unsigned frame_count);

/* CAL_STATUS: [7:0] outcome of the last CAL_ADOPT write or adoption
 * (PENDING, OK, LATE, CANCELLED or CAL_BUSY), [8] ADOPT_PENDING,
 * [9] ACTIVE_SET, [10] IN_FLIGHT. */
unsigned gdb_tile_cal_status(void *t);
/* set bit of the last step's tag */
int gdb_tile_cal_set(void *t);
/* active calibration of element elem (any pointer may be NULL) */
void gdb_tile_cal_active(void *t, int elem, int *gain_i, int *gain_q, int *delay,
                         int *fdelay);

/* Execute one descriptor (desc[0..7], word 7 = status word, not checked).
 * table_words: the 32-bit words the command reads from memory (pfb load:
 * 3,072 or 24,576 coefficients; wload: 16 words per slot, slot-major,
 * element 0..15, each {Q[15:0], I[15:0]}). table_len below the needed length
 * models a bus error after that many words:
 *   - pfb load: coefficients 0 .. table_len-1 are written, the rest keep
 *     their old values, status BUS_ERROR;
 *   - wload: the load stops at the last complete slot, i.e. slots
 *     first .. first + table_len/16 - 1 are written (all 16 elements each),
 *     nothing of the incomplete slot is written, status BUS_ERROR, detail =
 *     number of slots written, bank marked invalid.
 * enabled: 1 when the datapath is enabled (ENABLED set).
 * Returns the status code ([7:0] of word 7); gdb_tile_cmd_detail gives the
 * detail field ([31:16]). */
/* Readings of the interface document the model makes:
 *  - check order: BAD_OPCODE (opcode not 1..7), BAD_FIELD (word 0 [31:8],
 *    any unused bit of words 1..6, ranges, chain disagreement, offset > 320,
 *    misaligned table address), then the state checks (ENABLED, BANK_BUSY
 *    for the active or a sealed bank, COMMIT_BUSY, BANK_ACTIVE, LATE,
 *    BANK_INVALID, SHADOW_ECC before BIN_OWNED). mon and stats: BAD_FIELD on
 *    reserved bits, else UNSUPPORTED.
 *  - a wload or map refused with BANK_BUSY changes nothing.
 *  - map: BIN_OWNED whenever the requested bin is owned by another slot of
 *    the bank, also when the valid bit is clear (literal reading). detail =
 *    owner slot for BIN_OWNED, 0 otherwise.
 *  - wload: BAD_FIELD when first + count > 2,304. After a failed load the
 *    bank stays invalid until one successful wload covers [first of the
 *    failed load, end of its range); two failures before a recovery merge
 *    into the hull of both ranges.
 *  - ECC_INJECT: one-shot per kind. The flips apply to the next code word
 *    written of each selected kind (weights [20], maps [21], shadow [22]),
 *    then that kind bit clears; flip bits and bit numbers stay. A bit number
 *    beyond the code word width flips nothing. Sweep writes are not injected.
 *  - counter 38 counts every status other than OK and BUS_ERROR.
 *  - CHAIN reads position | length << 4 | role << 8 | offset << 16; the reset
 *    state (position 0 of 1, tail) reads 0x210 (the register table lists 12).
 */
int gdb_tile_cmd(void *t, const unsigned desc[8], const unsigned *table_words,
                 int table_len, int enabled);
int gdb_tile_cmd_detail(void *t);

/* Acquisition start: all histories zero (ingress, analysis, synthesis, switch
 * buffer), frame number of step 0. It is the frame start of that frame, at
 * which FRAME_PRESET and a pending adoption are judged. */
void gdb_tile_start(void *t, unsigned frame);

/* The same acquisition start in two calls, for a caller that sees the
 * element ports. gdb_tile_arm clears the histories once ENABLED is set, and
 * the acquisition then waits for its strobe, with FRAME_COUNT and ACQUIRED
 * unchanged. gdb_tile_strobe is called when the strobe that starts the
 * acquisition has been taken on every enabled lane while enabled. It is the
 * first frame start, numbered by interface section 2.1 (FRAME_PRESET when
 * armed, else gdb_tile_next_frame), so a disable before the first step
 * still leaves that frame numbered. It returns 1 when it started the
 * acquisition, 0 when none was waiting (never armed, already started, or
 * disabled since). A disable before the strobe leaves the numbering and an
 * armed FRAME_PRESET alone. gdb_tile_step of a waiting acquisition takes
 * the strobe first. */
void gdb_tile_arm(void *t);
int gdb_tile_strobe(void *t);

/* One step: raw 14-bit I and Q of element e, sample s at (e*128+s)*2 (+0 I,
 * +1 Q). Bits above [13:0] are ignored (the value is sign-extended from bit
 * 13). Runs ingress, analysis filter, FFT, corner turn and beamformer, and
 * keeps the 1,152 local beats. If the previous step's cascade / switch /
 * synthesis was not run by the caller, it is run here first (cascade with no
 * upstream) so that the synthesis history chains. */
void gdb_tile_step(void *t, const int raw_iq[GDB_NE * GDB_USER_M * 2]);

/* Local beats of the last step: beats[i*4 + 0..3] = I0,Q0,I1,Q1 (slot 2i,
 * slot 2i+1), 24-bit signed. tags[i*2+0] = cascade TUSER [31:0],
 * tags[i*2+1] = TUSER [39:32] ([37:32] reduced), as the beamformer sends
 * them: the head sets swap and swap_bank in steps 252 to 255 of the frame
 * before an armed commit's frame, a degraded tile sets degraded, and cal is
 * the step's calibration set. */
void gdb_tile_local(void *t, int beats[GDB_NBEAT * 4], int tags[GDB_NBEAT * 2]);

/* Cascade output of the last step: sat(local + upstream, 24). upstream is
 * ignored (taken as zero) at position 0 (head, or single tile) and when NULL.
 * Call at most once per step (saturations are counted on the first call; a
 * second call recomputes the output without counting). Every upstream beat
 * pairs with its local beat. */
void gdb_tile_cascade(void *t, const int *upstream, int out[GDB_NBEAT * 4]);

/* Same with the upstream tags of the step as they arrived, in arrival order
 * (up_tags[i*2+0/1] as for gdb_tile_local), and the output tags. The pairing
 * rules of the datasheet, section 3.5, are applied to one upstream step that arrives
 * within the skew the FIFOs hold:
 *   - the step opens on beat 0 whatever its tag; the first later beat with
 *     another frame or step counts a tag error (27), a wrong beat number a
 *     beat error (29), and that beat and the rest of the step are unpaired;
 *   - an upstream step whose beat 0 names another frame or step pairs with
 *     nothing;
 *   - an unpaired local beat leaves alone with degraded set. It counts as
 *     local_alone (31) when the whole upstream step is of an older frame or
 *     step and has no break, because every local beat then waits out its
 *     limit; a step that breaks or overflows is discarded and counts none;
 *   - a paired beat adds, copies the upstream degraded flag, and an upstream
 *     bank other than the local one counts one bank mismatch (28) per step;
 *   - a paired beat whose upstream cal bit differs from the local one is
 *     degraded and keeps the local cal bit, and the step counts one
 *     calibration set mismatch (47);
 *   - a paired upstream beat of steps 252 to 255 with swap set latches the
 *     announcement (bank, 16-bit frame of the local step); the head ignores
 *     its latch, so only tiles at other positions latch here. The latch is
 *     applied to that beat and every later beat of the frame, and cleared
 *     when a step of another frame starts at the output;
 *   - on the tail every output step holding a degraded beat counts once (33).
 * out_tags: swap and swap_bank from the latch (from the beamformer on the
 * head), degraded as above, the rest (cal included) as the local tag. up_tags NULL gives the
 * behaviour of gdb_tile_cascade. After gdb_tile_casc_time has decided the
 * step, its pairing and local_alone count replace the untimed ones above. */
void gdb_tile_cascade_tags(void *t, const int *upstream, const int *up_tags,
                           int out[GDB_NBEAT * 4], int out_tags[GDB_NBEAT * 2]);

/* The upstream step of the next gdb_tile_cascade_tags call finds the skew
 * FIFO full at this beat: one skew overflow (30), and that beat and the rest
 * of the step are unpaired, unless a tag or beat break comes first. */
void gdb_tile_up_overflow(void *t, int beat);

/* The upstream step of the next gdb_tile_cascade_tags call stops after beats
 * beats, because the upstream tile was disabled (0 for a step it never sent).
 * The local beats past the cut leave alone and degraded, each counted as
 * local_alone (31), and a cut inside the step counts one beat error (29) at
 * the next step whose upstream is whole (interface section 1.3). */
void gdb_tile_up_short(void *t, int beats);

/* Beat timing of one cascade step, in clock cycles of one time base.
 * local0 is the nominal cycle N of local beat 0 (interface section 5), and
 * up[i] the cycle in which upstream beat i of the step is taken at the
 * cascade input, -1 while it has not been. Local beat n enters the local
 * FIFO in N + n - 4 and can be at its head from N + n - 1, and an upstream
 * beat can be at the upstream head from 3 cycles after its take. */
typedef struct {
  long long local0;         /* nominal cycle of local beat 0 of the step */
  long long next_local0;    /* that of the next step, -1 when not known */
  const long long *up;      /* GDB_NBEAT upstream beats of the step */
  const long long *prev_up; /* those of the previous step, NULL when none */
  long long next_up0;       /* beat 0 of the next upstream step, -1 not yet */
  long long known;          /* every beat taken up to this cycle is given */
} gdb_casc_time_t;

/* Pairs the next gdb_tile_cascade_tags call by the decision table of the
 * datasheet, section 3.5, and the cycle meaning given there, for an enabled
 * tile whose downstream is always ready. In every cycle with a local beat at
 * the local head, by the upstream head of that cycle, the local beat
 *   - pairs with the upstream beat of its frame, step and beat number;
 *   - stays while an older upstream beat is discarded, or leaves alone,
 *     degraded, as local_alone (31) in that cycle if it has expired;
 *   - leaves alone, degraded and uncounted before a newer upstream beat (a
 *     later beat or the next step's beat 0), which stays;
 *   - with the upstream head empty, leaves alone, degraded, as local_alone
 *     and marks the upstream absent if it has expired or no wait applies.
 * A beat expires GDB_CSC_WAIT cycles after it reached the head, or in a
 * cycle in which GDB_CSC_WAIT beats that entered the local FIFO before it
 * are still there (the next step's beats included). No wait applies from the
 * cycle after a mark until the cycle after the next take (a take in the
 * marking cycle keeps the upstream present), except to beat 0 of a step
 * while a take came in the GDB_CSC_GAP_WINDOW cycles before the current
 * cycle, judged again in every cycle in which it waits, so it can leave
 * alone before it expires. A disable inside that window is not modelled.
 * An upstream stream that stops inside a step, or is silent for a whole
 * step, goes on with the next step's beat 0. The step must be whole in its
 * tags and of the local step or an older one. Returns 1 when every local
 * beat of the step has been decided by tm->known, 0 when the outcome needs
 * later cycles, -1 when the step is one this rule does not cover (a break, a
 * step ahead, an overflow, a beat taken past the cut of a short step named
 * by gdb_tile_up_short, or upstream beats of the previous step taken and
 * still queued at this step's end).
 * The cycle after the last decision, the absent mark and the upstream FIFO
 * carry over to the next step, and gdb_tile_start clears them. */
int gdb_tile_casc_time(void *t, const int *up_tags, const gdb_casc_time_t *tm);

/* A sample of lane finds its element FIFO full in cycle (calls in cycle
 * order). The first such cycle of an acquisition ends it, and counter 18
 * counts the enabled lanes reported for that cycle only (datasheet, section
 * 3.1). gdb_tile_start begins a new acquisition. */
void gdb_tile_lane_full(void *t, int lane, long long cycle);

/* ---------------------------------------------------------------------------
 * Commit scheduler (interface document 3.4, datasheet 5.3)
 *
 * The model runs the scheduler at the beamformer's step starts, which are
 * the gdb_tile_step calls. At the start of step 0 of frame G (the decision
 * point) it applies the decision table of the interface document, section
 * 3.4, before the bank of the step is chosen, so a swap makes the new bank
 * that of step 0 of G.
 * The head is the tile at position 0, a single tile included, and an armed
 * head announces on its own beats. An applied commit completes at the start
 * of step 2 of G.
 *
 * Commit (opcode 5) through gdb_tile_cmd with enabled = 1:
 *   - checks in order COMMIT_BUSY (armed, or applied and not complete),
 *     BANK_ACTIVE, LATE, BANK_INVALID; LATE counts counter 39 and counter 38
 *     like every other refusal;
 *   - LATE is judged from the beamformer position, the step last started:
 *     at position 0 when it is step 252 of F - 1 or later, elsewhere when
 *     it is step 0 of F or later (32-bit serial compare). No position (no
 *     step since gdb_tile_start or gdb_tile_disable) is never late.
 *     gdb_tile_cmd takes the position of the last gdb_tile_step call;
 *     gdb_tile_cmd_at takes the one given, for a caller whose model runs
 *     ahead of or behind the chip;
 *   - an accepted commit arms the tile and seals bank B: wload and map to it
 *     are refused with BANK_BUSY. After a swap the old bank stays sealed
 *     until completion.
 * Commit with enabled = 0 takes effect at once, sets COMMIT_STATUS to OK,
 * COMMIT_FRAME to word 2 and raises COMMIT_DONE.
 *
 * Where several rows of the decision table hold, each outcome applies: a
 * commit armed for a past frame is cancelled, and a missed commit is counted
 * as well when the announcement names a bank other than the active one.
 * Outcomes: a cancel sets the outcome CANCELLED, counts counter 40 and
 * raises COMMIT_CANCEL; a missed announcement counts counter 41 and degrades
 * the tile, which then sets degraded on its local beats until a decision
 * point at which the announcement for the frame names its active bank.
 * Completion sets the outcome OK and raises COMMIT_DONE.
 *
 * Frame numbers: the first step after gdb_tile_start is numbered as given,
 * that after gdb_tile_strobe by gdb_tile_next_frame, and every later step 0
 * the previous frame plus one, unless PRESET_ARM (CTRL bit 1,
 * gdb_tile_write_reg) is set: then the next frame start (the next
 * gdb_tile_start or gdb_tile_strobe, or the next step 0) takes FRAME_PRESET
 * (0x02C), clears the arm and cancels an armed commit. IRQ_STATUS writes
 * (0x020) clear the commit interrupt bits written as one.
 * ------------------------------------------------------------------------- */
int gdb_tile_cmd_at(void *t, const unsigned desc[8], const unsigned *table_words,
                    int table_len, int enabled, int pos_valid, unsigned pos_frame,
                    int pos_step);

/* ENABLED clears: an armed commit is cancelled, an applied one completes
 * (the old bank has left the flushed datapath), a pending adoption is
 * cancelled (CANCELLED, CAL_ERROR), IN_FLIGHT, ACQUIRED, the degraded state,
 * the announcement latch and the beamformer position clear. */
void gdb_tile_disable(void *t);

/* COMMIT_STATUS: [7:0] outcome (PENDING, OK or CANCELLED), [8] pending (armed
 * or applied and not complete), [9] bank of the last accepted commit, [10]
 * applied and not complete. COMMIT_FRAME: frame of the last accepted
 * commit. */
unsigned gdb_tile_commit_status(void *t);
unsigned gdb_tile_commit_frame(void *t);
int gdb_tile_degraded(void *t);
/* COMMIT_DONE, COMMIT_CANCEL, CAL_DONE and CAL_ERROR bits of IRQ_STATUS
 * raised since reset or the last clearing write */
unsigned gdb_tile_irq(void *t);
/* banks refused with BANK_BUSY besides the active one, bit per bank */
int gdb_tile_sealed(void *t);
/* announcement latch of a non-head tile: returns valid, gives the bank and
 * the 16-bit frame it was latched in */
int gdb_tile_announce(void *t, int *bank, unsigned *frame);
int gdb_tile_preset_pending(void *t);

/* Feeder samples of the last step (tail only, zeros otherwise):
 * out[n*2+0/1] = I,Q of f[1024 m + n], n = 0..1023. Uses the cascade output
 * (computed with no upstream if gdb_tile_cascade was not called).
 * zeroed_bins[b] = 1 marks a feeder bin that a slot of the step's bank owns
 * but that no slot wrote in this step, because the owner's map word had a
 * double-bit error or names another bin. Such a bin is zero (fixed-point datapath, section 7.3),
 * like a bin that no slot owns. */
void gdb_tile_feeder(void *t, int out[GDB_FEED_HOP * 2], int zeroed_bins[GDB_FEED_K]);

/* Counter value (interface document, section 2.3), 32-bit saturating. Counters modelled:
 * 0-15 clip, 16 ingress gain sat, 19 pfb_a sat, 20 fft_a sat, 21 bfm sat,
 * 46 fine delay sat, 47 cascade calibration set mismatches,
 * 22-25 weight/map corrected/uncorrectable, 26 cascade sat, 34 switch sat,
 * 35 inverse FFT sat, 36 synthesis sat, 38 refused commands,
 * 42-43 shadow corrected/uncorrectable, and from the scheduler and the
 * pairing of gdb_tile_cascade_tags 27-31, 33, 39-41 (30 from the
 * overflows the caller names, 31 exact with the beat timing of
 * gdb_tile_casc_time), and 18 from the overflows that
 * gdb_tile_lane_full reports. Counters 17, 32 and 37 depend on timing and
 * 44-45 on the scrubber; they stay zero here. */
unsigned long long gdb_tile_counter(void *t, int index);

/* Helpers */
/* corner-turn content of the last step: Z_e[k] (after fine delay, 18-bit) */
void gdb_tile_user_sub_sample(void *t, int elem, int sub, int *i, int *q);
/* analysis FFT output of the last step: X_e[k] (corrected, 18-bit) */
void gdb_tile_fft_sub_sample(void *t, int elem, int sub, int *i, int *q);
/* branch output u[r] of element e of the last step (analysis filter out) */
void gdb_tile_pfb_sample(void *t, int elem, int r, int *i, int *q);
/* ingress output y of element e, sample s (0..127) of the last step */
void gdb_tile_ingress_sample(void *t, int elem, int s, int *i, int *q);
/* inverse FFT input V[b] (after parity sign) and output z[n] of last step */
void gdb_tile_switch_bin(void *t, int bin, int *i, int *q);
void gdb_tile_ifft_sample(void *t, int n, int *i, int *q);
/* decoded map fields of slot in bank as the beamformer sees them now:
 * returns 0 clean, 1 corrected, 2 uncorrectable; *word = decoded 36-bit data */
int gdb_tile_map_word(void *t, int bank, int slot, unsigned long long *word);
/* stored code words (after any injection) */
unsigned long long gdb_tile_map_code(void *t, int bank, int slot);
unsigned long long gdb_tile_wgt_code(void *t, int bank, int slot, int elem);
unsigned long long gdb_tile_shadow_code(void *t, int bank, int slot);
/* the scrubber's rebuild of an uncorrectable shadow word from the slot's map
 * word: returns 1 when rewritten, 0 when the shadow word is not uncorrectable
 * or the map word is uncorrectable too */
int gdb_tile_shadow_rebuild(void *t, int bank, int slot);
/* bin table: returns -1 when bin is not owned, else the owner slot */
int gdb_tile_bin_owner(void *t, int bank, int bin);
int gdb_tile_bank_valid(void *t);          /* BANK_VALID[1:0] */
int gdb_tile_active_bank(void *t);
int gdb_tile_chain(void *t);               /* CHAIN register value */
unsigned gdb_tile_reg_ecc_inject(void *t); /* ECC_INJECT after one-shot use */
unsigned gdb_tile_reg_hop_latency(void *t);
unsigned gdb_tile_frame(void *t);          /* frame of the last frame start */
int gdb_tile_step_num(void *t);            /* step in frame of the last step */
/* number the next acquisition's first frame gets without PRESET_ARM
 * (interface document, section 2.1): 0 after reset, else the number of the
 * last frame start + 1, also when its acquisition was cut before a step */
unsigned gdb_tile_next_frame(void *t);
/* coefficient tables as loaded (sign-extended 18-bit) */
int gdb_tile_coef_user(void *t, int idx);
int gdb_tile_coef_feeder(void *t, int idx);

#ifdef __cplusplus
}
#endif

#endif /* GDB_MODEL_H */
