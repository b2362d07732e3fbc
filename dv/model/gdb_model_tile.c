/* -----------------------------------------------------------------------------
 * gdb_model_tile.c : tile model (one chip) of the reference model
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"

#include <limits.h>
#include <stdlib.h>
#include <string.h>

#define NE GDB_NE
#define NSLOT GDB_NSLOT
#define NTRAF GDB_NTRAF
#define NBEAT GDB_NBEAT
#define NBIN GDB_FEED_K
#define UK GDB_USER_K
#define UM GDB_USER_M
#define HOP GDB_FEED_HOP
#define XH 256   /* raw input history (delay <= 64) */
#define YH 4096  /* ingress output history (the full filter spans 3,072 samples) */
#define ZH 24    /* inverse FFT outputs kept for the commutator */
#define SLOT_MASK ((1u << GDB_SLOT_W) - 1u)
#define TAG_HI_BANK GDB_TAG_HI_BANK

typedef unsigned long long u64;

/* Cascade state that one timed step hands to the next */
typedef struct {
  long long free;      /* first cycle the next step's beat 0 can be at the head */
  long long absent_at; /* cycle the upstream was last marked absent */
  int up_next;         /* first upstream beat of the step still in its FIFO */
  long long up_left;   /* cycle the last upstream beat left its FIFO head */
} casc_carry_t;

typedef struct {
  /* registers */
  int reg_gain_i[NE], reg_gain_q[NE], reg_delay[NE], reg_fdelay[NE]; /* standby set */
  unsigned lane_en, fft_a_scale, fft_s_scale, hop_latency, ecc_inject;
  /* chain */
  int position, length, role, offset;
  /* tables */
  int h[GDB_USER_COEFS];
  int g[GDB_FEED_COEFS];
  u64 wgt[2][NSLOT][NE];
  u64 map[2][NSLOT];
  u64 shadow[2][NTRAF];
  int bin_owner[2][NBIN]; /* -1 free */
  int active_bank;
  int bank_valid[2];
  int inv_lo[2], inv_hi[2];
  int detail;
  /* acquisition */
  unsigned frame0;
  int numbered;         /* a frame start has numbered a frame since reset */
  int waiting;          /* enabled, waiting for the strobe of the acquisition */
  long long nsteps;     /* steps run since start */
  long long m;          /* absolute index of the last step */
  /* calibration adoption */
  int act_gain_i[NE], act_gain_q[NE], act_delay[NE];
  int fdelay[2][NE];      /* fine delays of both sets */
  int cal_set;            /* ACTIVE_SET */
  int ctrl_enable;        /* CTRL.ENABLE as last written */
  int enabled, acquired;
  unsigned cal_frame;     /* CAL_FRAME */
  int cal_pending, cal_next;
  unsigned cal_target;    /* frame named by the pending adoption */
  int cal_in_flight;
  int cal_outcome;        /* CAL_STATUS[7:0] */
  int cal_skip;           /* frame starts up to cal_skip_frame were passed */
  unsigned cal_skip_frame;
  int step_set;           /* set bit of the last step */
  int xi[NE][XH], xq[NE][XH];
  int yi[NE][YH], yq[NE][YH];
  /* last step */
  int u[NE][2 * UK];
  int X[NE][2 * UK];       /* X_e[k], natural k, I,Q */
  int Z[NE][2 * UK];       /* after fine delay */
  int beats[NBEAT * 4];
  int tags[NBEAT * 2];
  int slot_st[NSLOT];   /* map decode status of the step: 0,1,2 */
  u64 slot_map[NSLOT];  /* decoded map data */
  int bank_of_step;
  int casc[NBEAT * 4];
  int casc_done, feed_done;
  int V[NBIN * 2];
  int zeroed[NBIN];     /* owned bins that no slot wrote in the step */
  int z[ZH][2 * NBIN];  /* z[(m) % ZH] */
  int feed[HOP * 2];
  /* commit scheduler */
  unsigned frame_preset;
  int preset_armed;
  unsigned cur_frame;     /* frame of the step in progress */
  int pos_valid;          /* the beamformer has started a step since start */
  unsigned pos_frame;
  int pos_step;
  int armed, arm_bank;    /* accepted commit waiting for its decision point */
  unsigned arm_frame;
  int applied;            /* swapped, not yet complete */
  int applied_steps;
  int old_bank;
  int outcome;            /* COMMIT_STATUS[7:0] */
  int last_bank;          /* COMMIT_STATUS[9] */
  unsigned commit_frame;  /* COMMIT_FRAME */
  int degraded;
  int announce_step;      /* head: swap flag on the beats of this step */
  int ann_valid, ann_bank;
  unsigned ann_frame;     /* 16-bit frame of the beats it was latched from */
  unsigned irq;           /* COMMIT_DONE, COMMIT_CANCEL, CAL_DONE, CAL_ERROR */
  int out_tags[NBEAT * 2];
  int ovf_beat;           /* upstream beat of the next step that overflows */
  int up_short;           /* upstream beats of the next step, -1 for all */
  int short_pending;      /* a short upstream step waits for the next beat 0 */
  signed char timed[NBEAT]; /* decided pairing of the next step, see CASC_* */
  int timed_valid;
  casc_carry_t timed_carry; /* carry of the decided step */
  casc_carry_t casc_carry;  /* carry of the last step out */
  int lane_full_seen;     /* an overflow has ended the acquisition */
  long long lane_full_cycle;
  /* counters */
  u64 cnt[GDB_NUM_COUNTERS];
} tile_t;

static void cnt_add(tile_t *t, int idx, long long n)
{
  if (n <= 0) return;
  u64 v = t->cnt[idx] + (u64)n;
  t->cnt[idx] = v > 0xFFFFFFFFULL ? 0xFFFFFFFFULL : v;
}

static int sext(unsigned v, int w)
{
  unsigned m = 1u << (w - 1);
  v &= (w >= 32) ? 0xFFFFFFFFu : ((1u << w) - 1);
  return (int)((v ^ m) - m);
}

void *gdb_tile_new(void)
{
  tile_t *t = (tile_t *)calloc(1, sizeof(tile_t));
  if (t) gdb_tile_reset(t);
  return t;
}

void gdb_tile_free(void *t) { free(t); }

void gdb_tile_copy(void *dst, const void *src) { memcpy(dst, src, sizeof(tile_t)); }

static void sched_cancel(tile_t *t);
static void cal_frame_start(tile_t *t, unsigned frame, int preset);

/* histories and cascade state of a new acquisition */
static void acq_clear(tile_t *t)
{
  t->pos_valid = 0;
  t->announce_step = 0;
  t->ann_valid = 0;
  t->ovf_beat = -1;
  t->up_short = -1;
  t->short_pending = 0;
  t->timed_valid = 0;
  t->casc_carry = (casc_carry_t){LLONG_MIN, LLONG_MIN, NBEAT, LLONG_MIN};
  t->lane_full_seen = 0;
  t->nsteps = 0;
  t->m = -1;
  memset(t->xi, 0, sizeof(t->xi));
  memset(t->xq, 0, sizeof(t->xq));
  memset(t->yi, 0, sizeof(t->yi));
  memset(t->yq, 0, sizeof(t->yq));
  memset(t->z, 0, sizeof(t->z));
  memset(t->beats, 0, sizeof(t->beats));
  memset(t->casc, 0, sizeof(t->casc));
  t->casc_done = 1;
  t->feed_done = 1;
}

/* first frame start of an acquisition */
static void acq_frame_start(tile_t *t, unsigned frame)
{
  int preset = t->preset_armed;
  if (preset) {
    frame = t->frame_preset;
    t->preset_armed = 0;
    if (t->armed) sched_cancel(t);
  }
  t->frame0 = frame;
  t->cur_frame = frame;
  t->numbered = 1;
  t->waiting = 0;
  t->acquired = 1;
  cal_frame_start(t, frame, preset);
}

void gdb_tile_start(void *vt, unsigned frame)
{
  tile_t *t = (tile_t *)vt;
  acq_clear(t);
  t->enabled = 1;
  acq_frame_start(t, frame);
}

void gdb_tile_arm(void *vt)
{
  tile_t *t = (tile_t *)vt;
  acq_clear(t);
  t->enabled = 1;
  t->acquired = 0;
  t->waiting = 1;
}

int gdb_tile_strobe(void *vt)
{
  tile_t *t = (tile_t *)vt;
  if (!t->waiting || !t->enabled) return 0;
  acq_frame_start(t, gdb_tile_next_frame(t));
  return 1;
}

void gdb_tile_reset(void *vt)
{
  tile_t *t = (tile_t *)vt;
  memset(t, 0, sizeof(*t));
  t->ovf_beat = -1;
  t->up_short = -1;
  for (int e = 0; e < NE; e++) {
    t->reg_gain_i[e] = 0x4000;
    t->act_gain_i[e] = 0x4000;
  }
  t->lane_en = (1u << NE) - 1u;
  t->fft_a_scale = (1u << GDB_FFT_A_STAGES) - 1u;
  t->fft_s_scale = 0x007;
  t->hop_latency = 0;
  t->ecc_inject = 0;
  t->position = 0;
  t->length = 1;
  t->role = 2;
  t->offset = 0;
  for (int b = 0; b < 2; b++)
    for (int k = 0; k < NBIN; k++) t->bin_owner[b][k] = -1;
  t->active_bank = 0;
  t->bank_valid[0] = t->bank_valid[1] = 1;
  acq_clear(t);
}

/* ---------------------------------------------------------------------------
 * Calibration adoption (interface document, section 2.5)
 * ------------------------------------------------------------------------- */
static int frame_diff(unsigned a, unsigned b);

static void cal_adopted(tile_t *t)
{
  for (int e = 0; e < NE; e++) {
    t->act_gain_i[e] = t->reg_gain_i[e];
    t->act_gain_q[e] = t->reg_gain_q[e];
    t->act_delay[e] = t->reg_delay[e];
  }
  t->cal_set ^= 1;
  memcpy(t->fdelay[t->cal_set], t->reg_fdelay, sizeof(t->reg_fdelay));
  t->cal_pending = 0;
  t->cal_outcome = GDB_ST_OK;
  t->cal_in_flight = t->enabled;
  t->irq |= GDB_IRQ_CAL_DONE;
}

static void cal_refused(tile_t *t, int status)
{
  t->cal_pending = 0;
  t->cal_outcome = status;
  t->irq |= GDB_IRQ_CAL_ERROR;
}

static void cal_adopt(tile_t *t, unsigned next)
{
  if (t->cal_pending || t->cal_in_flight) {
    t->cal_outcome = GDB_ST_CAL_BUSY;
    t->irq |= GDB_IRQ_CAL_ERROR;
    return;
  }
  if (!t->enabled) {
    cal_adopted(t);
    return;
  }
  if (!next && t->acquired && frame_diff(t->cal_frame, t->cur_frame) <= 0) {
    cal_refused(t, GDB_ST_LATE);
    return;
  }
  t->cal_pending = 1;
  t->cal_next = (int)next;
  t->cal_target = t->cal_frame;
  t->cal_outcome = GDB_ST_PENDING;
  t->cal_skip = 0;
}

/* a pending adoption at the start of frame n, after the frame number */
static void cal_frame_start(tile_t *t, unsigned n, int preset)
{
  if (!t->cal_pending) return;
  if (t->cal_skip) {
    if (!preset && frame_diff(n, t->cal_skip_frame) <= 0) return;
    t->cal_skip = 0;
  }
  if (preset)
    cal_refused(t, GDB_ST_CANCELLED);
  else if (t->cal_next || n == t->cal_target)
    cal_adopted(t);
  else if (frame_diff(t->cal_target, n) < 0)
    cal_refused(t, GDB_ST_LATE);
}

unsigned gdb_tile_cal_status(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return (unsigned)t->cal_outcome | ((unsigned)t->cal_pending << 8) |
         ((unsigned)t->cal_set << 9) | ((unsigned)t->cal_in_flight << 10);
}

int gdb_tile_cal_set(void *vt) { return ((tile_t *)vt)->step_set; }

void gdb_tile_cal_active(void *vt, int elem, int *gain_i, int *gain_q, int *delay, int *fdelay)
{
  tile_t *t = (tile_t *)vt;
  int e = elem % NE;
  if (gain_i) *gain_i = t->act_gain_i[e];
  if (gain_q) *gain_q = t->act_gain_q[e];
  if (delay) *delay = t->act_delay[e];
  if (fdelay) *fdelay = t->fdelay[t->cal_set][e];
}

void gdb_tile_write_reg(void *vt, int offset, unsigned value)
{
  tile_t *t = (tile_t *)vt;
  if (offset == 0x008) {
    if (value & 4u) memset(t->cnt, 0, sizeof(t->cnt));
    if (value & 2u) t->preset_armed = 1;
    if (value & 1u) {
      t->ctrl_enable = 1;
      t->enabled = 1;
    } else if (t->ctrl_enable) {
      gdb_tile_disable(t);
    }
  } else if (offset == 0x06C) {
    t->cal_frame = value;
  } else if (offset == 0x070) {
    cal_adopt(t, value & 1u);
  } else if (offset == 0x02C) {
    t->frame_preset = value;
  } else if (offset == 0x020) {
    t->irq &= ~value;
  } else if (offset == 0x03C) {
    t->hop_latency = value & ((1u << GDB_HOP_W) - 1u);
  } else if (offset == 0x040) {
    t->fft_a_scale = value & ((1u << GDB_FFT_A_STAGES) - 1u);
  } else if (offset == 0x044) {
    t->fft_s_scale = value & ((1u << GDB_FFT_S_STAGES) - 1u);
  } else if (offset == 0x048) {
    t->lane_en = value & ((1u << NE) - 1u);
  } else if (offset == 0x04C) {
    t->ecc_inject = value & 0x733F3Fu;
  } else if (offset >= 0x080 && offset < 0x0C0 && (offset & 3) == 0) {
    int e = (offset - 0x080) >> 2;
    if (e >= NE) return;
    t->reg_gain_i[e] = sext(value & 0xFFFF, 16);
    t->reg_gain_q[e] = sext(value >> 16, 16);
  } else if (offset >= 0x0C0 && offset < 0x100 && (offset & 3) == 0) {
    int e = (offset - 0x0C0) >> 2;
    if (e >= NE) return;
    unsigned d = value & 0x7F;
    if (d <= 64) t->reg_delay[e] = (int)d;
  } else if (offset >= 0x1C0 && offset < 0x200 && (offset & 3) == 0) {
    int e = (offset - 0x1C0) >> 2;
    if (e >= NE) return;
    t->reg_fdelay[e] = sext(value & 0x1FF, 9);
  }
}

void gdb_tile_write_reg_at(void *vt, int offset, unsigned value, int acquired,
                           unsigned frame_count)
{
  tile_t *t = (tile_t *)vt;
  if (offset != 0x070) {
    gdb_tile_write_reg(vt, offset, value);
    return;
  }
  int busy = t->cal_pending || t->cal_in_flight;
  int was_acquired = t->acquired;
  unsigned was_frame = t->cur_frame;
  t->acquired = acquired;
  t->cur_frame = frame_count;
  cal_adopt(t, value & 1u);
  t->acquired = was_acquired;
  t->cur_frame = was_frame;
  if (!busy && t->cal_pending && acquired) {
    t->cal_skip = 1;
    t->cal_skip_frame = frame_count;
  }
}

/* ---------------------------------------------------------------------------
 * ECC injection: one-shot per kind (bit 20 weights, 21 maps, 22 shadow)
 * ------------------------------------------------------------------------- */
static u64 inject(tile_t *t, u64 code, int kind_bit, int code_w)
{
  unsigned r = t->ecc_inject;
  if (!((r >> kind_bit) & 1u)) return code;
  int a = (int)(r & 0x3F), b = (int)((r >> 8) & 0x3F);
  if (((r >> 16) & 1u) && a < code_w) code ^= 1ULL << a;
  if (((r >> 17) & 1u) && b < code_w) code ^= 1ULL << b;
  t->ecc_inject &= ~(1u << kind_bit);
  return code;
}

/* ---------------------------------------------------------------------------
 * Commit scheduler (interface document, section 3.4)
 * ------------------------------------------------------------------------- */
static int is_head(const tile_t *t) { return t->position == 0; }

/* serial compare of 32-bit frame numbers: a - b as a signed value */
static int frame_diff(unsigned a, unsigned b) { return (int)(a - b); }

static int bank_sealed(const tile_t *t, int bank)
{
  if (t->armed && bank == t->arm_bank) return 1;
  if (t->applied && bank == t->old_bank) return 1;
  return 0;
}

static int commit_late(const tile_t *t, unsigned frame)
{
  if (!t->pos_valid) return 0;
  if (is_head(t)) {
    int d = frame_diff(t->pos_frame, frame - 1u);
    return d > 0 || (d == 0 && t->pos_step >= GDB_ANNOUNCE_FIRST_STEP);
  }
  return frame_diff(t->pos_frame, frame) >= 0;
}

static void sched_cancel(tile_t *t)
{
  t->armed = 0;
  t->outcome = GDB_ST_CANCELLED;
  t->irq |= GDB_IRQ_COMMIT_CANCEL;
  cnt_add(t, 40, 1);
}

static void sched_complete(tile_t *t)
{
  t->applied = 0;
  t->outcome = GDB_ST_OK;
  t->irq |= GDB_IRQ_COMMIT_DONE;
}

/* decision point of frame g, before the bank of step 0 is chosen */
static void sched_decide(tile_t *t, unsigned g)
{
  int ann = !is_head(t) && t->ann_valid &&
            t->ann_frame == ((g - 1u) & 0xFFFFu);
  int was_degraded = t->degraded;
  if (t->armed && t->arm_frame == g) {
    if (is_head(t) || (ann && t->ann_bank == t->arm_bank)) {
      t->armed = 0;
      t->applied = 1;
      t->applied_steps = 0;
      t->old_bank = t->active_bank;
      t->active_bank = t->arm_bank;
    } else if (!ann) {
      sched_cancel(t);
    } else {
      sched_cancel(t);
      cnt_add(t, 41, 1);
      t->degraded = 1;
      return;
    }
  } else {
    /* not armed for g: every row that holds applies */
    if (t->armed && frame_diff(t->arm_frame, g) < 0) sched_cancel(t);
    if (ann && t->ann_bank != t->active_bank) {
      cnt_add(t, 41, 1);
      t->degraded = 1;
      return;
    }
  }
  /* the chain agrees again, at a decision point after the one that degraded */
  if (was_degraded && ann && t->ann_bank == t->active_bank) t->degraded = 0;
}

/* the beamformer starts step sim of frame */
static void sched_step_start(tile_t *t, unsigned frame, int sim)
{
  if (t->applied && ++t->applied_steps >= GDB_COMMIT_DONE_STEPS)
    sched_complete(t);
  if (sim == 0) sched_decide(t, frame);
  t->pos_valid = 1;
  t->pos_frame = frame;
  t->pos_step = sim;
  t->announce_step = is_head(t) && t->armed &&
                     t->arm_frame - 1u == frame &&
                     sim >= GDB_ANNOUNCE_FIRST_STEP;
}

void gdb_tile_disable(void *vt)
{
  tile_t *t = (tile_t *)vt;
  if (t->armed) sched_cancel(t);
  if (t->applied) sched_complete(t);
  if (t->cal_pending) cal_refused(t, GDB_ST_CANCELLED);
  t->cal_in_flight = 0;
  t->ctrl_enable = 0;
  t->enabled = 0;
  t->acquired = 0;
  t->waiting = 0;
  t->degraded = 0;
  t->ann_valid = 0;
  t->announce_step = 0;
  t->pos_valid = 0;
}

unsigned gdb_tile_commit_status(void *vt)
{
  tile_t *t = (tile_t *)vt;
  int pending = t->armed || t->applied;
  return (unsigned)t->outcome | ((unsigned)pending << 8) |
         ((unsigned)(pending && t->last_bank) << 9) | ((unsigned)t->applied << 10);
}

unsigned gdb_tile_commit_frame(void *vt) { return ((tile_t *)vt)->commit_frame; }
int gdb_tile_degraded(void *vt) { return ((tile_t *)vt)->degraded; }
unsigned gdb_tile_irq(void *vt) { return ((tile_t *)vt)->irq; }

int gdb_tile_sealed(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return bank_sealed(t, 0) | (bank_sealed(t, 1) << 1);
}

int gdb_tile_announce(void *vt, int *bank, unsigned *frame)
{
  tile_t *t = (tile_t *)vt;
  if (bank) *bank = t->ann_bank;
  if (frame) *frame = t->ann_frame;
  return t->ann_valid;
}

int gdb_tile_preset_pending(void *vt) { return ((tile_t *)vt)->preset_armed; }

/* ---------------------------------------------------------------------------
 * Commands (interface document, section 3)
 * ------------------------------------------------------------------------- */
int gdb_tile_cmd_detail(void *vt) { return ((tile_t *)vt)->detail; }

static int cmd_exec(tile_t *t, const unsigned d[8], const unsigned *tw, int tl,
                    int enabled)
{
  unsigned op = d[0] & 0xFF;
  t->detail = 0;
  if (op < 1 || op > 8) return GDB_ST_BAD_OPCODE;
  if (d[0] & ~0xFFu) return GDB_ST_BAD_FIELD;
  /* unused words (word 7 is the status word and is not checked) */
  static const unsigned used_mask[9][7] = {
      {0},
      /* chain */ {0x7, 0xF, 0x3, 0, 0, 0, 0},
      /* pfb   */ {0x1, 0xFFFFFFF0u, 0, 0, 0, 0, 0},
      /* wload */ {0x1, SLOT_MASK, 0x1FFF, 0xFFFFFFF0u, 0, 0, 0},
      /* map   */ {0x1, SLOT_MASK, UK - 1, NBIN - 1, 0xFFFF, 0x1, 0},
      /* commit*/ {0x1, 0xFFFFFFFFu, 0, 0, 0, 0, 0},
      /* mon   */ {SLOT_MASK, UK - 1, 0xFFFF, 0xFFFFFFFFu, 0, 0, 0},
      /* stats */ {0xFFFFFFFFu, 0x1, 0, 0, 0, 0, 0},
      /* cov   */ {0xFFF, 0xFFF, 0xFF, 0xFFFFFFFFu, 0, 0, 0},
  };
  for (int w = 1; w <= 6; w++)
    if (d[w] & ~used_mask[op][w - 1]) return GDB_ST_BAD_FIELD;

  switch (op) {
  case 1: { /* chain */
    int pos = (int)d[1], len = (int)d[2], role = (int)d[3];
    if (len < 1 || len > 7 || pos >= len || role > 2) return GDB_ST_BAD_FIELD;
    int want = (len == 1) ? 2 : (pos == 0 ? 0 : (pos == len - 1 ? 2 : 1));
    if (role != want) return GDB_ST_BAD_FIELD;
    int off = pos * (int)t->hop_latency;
    if (off > GDB_MAX_OFFSET) return GDB_ST_BAD_FIELD;
    if (enabled) return GDB_ST_ENABLED;
    t->position = pos;
    t->length = len;
    t->role = role;
    t->offset = off;
    return GDB_ST_OK;
  }
  case 2: { /* pfb load */
    if (enabled) return GDB_ST_ENABLED;
    int side = (int)(d[1] & 1);
    int need = side ? GDB_FEED_COEFS : GDB_USER_COEFS;
    int n = tl < need ? (tl < 0 ? 0 : tl) : need;
    for (int i = 0; i < n; i++) {
      int c = sext(tw[i] & 0x3FFFF, 18);
      if (side) t->g[i] = c; else t->h[i] = c;
    }
    return n < need ? GDB_ST_BUS_ERROR : GDB_ST_OK;
  }
  case 3: { /* wload */
    int bank = (int)(d[1] & 1);
    int first = (int)d[2], count = (int)d[3];
    if (first >= NSLOT || count < 1 || count > NSLOT || first + count > NSLOT)
      return GDB_ST_BAD_FIELD;
    if (enabled && (bank == t->active_bank || bank_sealed(t, bank)))
      return GDB_ST_BANK_BUSY;
    int avail = tl < 0 ? 0 : tl / 16;
    int nsl = avail < count ? avail : count;
    for (int s = 0; s < nsl; s++)
      for (int e = 0; e < NE; e++) {
        u64 c = gdb_ref_secded_encode(tw[s * 16 + e], 32);
        t->wgt[bank][first + s][e] = inject(t, c, 20, 39);
      }
    t->detail = nsl;
    if (nsl < count) {
      int lo = first, hi = first + count;
      if (!t->bank_valid[bank]) {
        if (t->inv_lo[bank] < lo) lo = t->inv_lo[bank];
        if (t->inv_hi[bank] > hi) hi = t->inv_hi[bank];
      }
      t->bank_valid[bank] = 0;
      t->inv_lo[bank] = lo;
      t->inv_hi[bank] = hi;
      return GDB_ST_BUS_ERROR;
    }
    if (!t->bank_valid[bank] && first <= t->inv_lo[bank] &&
        first + count >= t->inv_hi[bank])
      t->bank_valid[bank] = 1;
    return GDB_ST_OK;
  }
  case 4: { /* map */
    int bank = (int)(d[1] & 1);
    int slot = (int)d[2];
    unsigned sub = d[3], bin = d[4], gain = d[5], valid = d[6] & 1;
    if (slot >= NSLOT) return GDB_ST_BAD_FIELD;
    if (enabled && (bank == t->active_bank || bank_sealed(t, bank)))
      return GDB_ST_BANK_BUSY;
    u64 data = ((u64)valid << 35) | ((u64)sub << 27) | ((u64)bin << 16) | gain;
    if (slot < NTRAF) {
      u64 sh;
      int st = gdb_ref_secded_decode(t->shadow[bank][slot], 32, &sh);
      if (st == 1) cnt_add(t, 42, 1);
      if (st == 2) {
        cnt_add(t, 43, 1);
        return GDB_ST_SHADOW_ECC;
      }
      int owner = t->bin_owner[bank][bin];
      if (valid && owner >= 0 && owner != slot) {
        return GDB_ST_BIN_OWNED;
      }
      int old_valid = (int)((sh >> 11) & 1), old_bin = (int)(sh & 0x7FF);
      if (old_valid && t->bin_owner[bank][old_bin] == slot)
        t->bin_owner[bank][old_bin] = -1;
      if (valid) t->bin_owner[bank][bin] = slot;
      u64 shw = ((u64)valid << 11) | bin;
      t->shadow[bank][slot] = inject(t, gdb_ref_secded_encode(shw, 32), 22, 39);
    }
    t->map[bank][slot] = inject(t, gdb_ref_secded_encode(data, 36), 21, 43);
    return GDB_ST_OK;
  }
  case 5: { /* commit */
    int bank = (int)(d[1] & 1);
    unsigned frame = d[2];
    if (!enabled) {
      if (bank == t->active_bank) return GDB_ST_BANK_ACTIVE;
      if (!t->bank_valid[bank]) return GDB_ST_BANK_INVALID;
      t->active_bank = bank;
      t->outcome = GDB_ST_OK;
      t->last_bank = bank;
      t->commit_frame = frame;
      t->irq |= GDB_IRQ_COMMIT_DONE;
      return GDB_ST_OK;
    }
    if (t->armed || t->applied) return GDB_ST_COMMIT_BUSY;
    if (bank == t->active_bank) return GDB_ST_BANK_ACTIVE;
    if (commit_late(t, frame)) {
      cnt_add(t, 39, 1);
      return GDB_ST_LATE;
    }
    if (!t->bank_valid[bank]) return GDB_ST_BANK_INVALID;
    t->armed = 1;
    t->arm_bank = bank;
    t->arm_frame = frame;
    t->outcome = GDB_ST_PENDING;
    t->last_bank = bank;
    t->commit_frame = frame;
    return GDB_ST_OK;
  }
  default: /* mon, stats, cov */
    return GDB_ST_UNSUPPORTED;
  }
}

int gdb_tile_cmd(void *vt, const unsigned desc[8], const unsigned *table_words,
                 int table_len, int enabled)
{
  tile_t *t = (tile_t *)vt;
  int st = cmd_exec(t, desc, table_words, table_len, enabled);
  if (st != GDB_ST_OK && st != GDB_ST_BUS_ERROR) cnt_add(t, 38, 1);
  return st;
}

int gdb_tile_cmd_at(void *vt, const unsigned desc[8], const unsigned *table_words,
                    int table_len, int enabled, int pos_valid, unsigned pos_frame,
                    int pos_step)
{
  tile_t *t = (tile_t *)vt;
  int valid = t->pos_valid, step = t->pos_step;
  unsigned frame = t->pos_frame;
  t->pos_valid = pos_valid;
  t->pos_frame = pos_frame;
  t->pos_step = pos_step;
  int st = gdb_tile_cmd(vt, desc, table_words, table_len, enabled);
  t->pos_valid = valid;
  t->pos_frame = frame;
  t->pos_step = step;
  return st;
}

/* ---------------------------------------------------------------------------
 * Datapath
 * ------------------------------------------------------------------------- */
static void run_switch_synth(tile_t *t);

#define TAG_FRAME(lo) ((unsigned)(lo) & 0xFFFFu)
#define TAG_STEP(lo) (((unsigned)(lo) >> 16) & 0xFFu)
#define TAG_BEAT(lo, hi) \
  ((((unsigned)(lo) >> 24) & 0xFFu) | (((unsigned)(hi) & ((1u << TAG_HI_BANK) - 1u)) << 8))
#define TAG_BANK(hi) (((unsigned)(hi) >> TAG_HI_BANK) & 1u)
#define TAG_SWAP(hi) (((unsigned)(hi) >> (TAG_HI_BANK + 1)) & 1u)
#define TAG_SWAP_BANK(hi) (((unsigned)(hi) >> (TAG_HI_BANK + 2)) & 1u)
#define TAG_DEGRADED(hi) (((unsigned)(hi) >> (TAG_HI_BANK + 3)) & 1u)
#define TAG_CAL(hi) (((unsigned)(hi) >> (TAG_HI_BANK + 4)) & 1u)

/* outcome of a local beat under the beat timing */
#define CASC_ALONE 0
#define CASC_PAIRED 1
#define CASC_COUNTED 2

/* serial order of two 16-bit frame and step tags: 1 when a is before b */
static int step_older(unsigned af, unsigned as, unsigned bf, unsigned bs)
{
  unsigned d = (((af & 0xFFFFu) << 8 | (as & 0xFFu)) - ((bf & 0xFFFFu) << 8 | (bs & 0xFFu))) &
               0xFFFFFFu;
  return (d >> 23) & 1u;
}

/* Pairs one upstream step with the local step (datasheet 3.5). Without tags
 * every upstream beat pairs. */
static void run_cascade(tile_t *t, const int *up, const int *up_tags, int count)
{
  int sat = 0;
  int use_up = up && t->position != 0;
  int paired_to = use_up ? NBEAT : 0;
  int tag_err = 0, beat_err = 0, bank_err = 0, cal_err = 0, any_degraded = 0, alone = 0;
  unsigned frame = TAG_FRAME(t->tags[0]), step = TAG_STEP(t->tags[0]);
  if (use_up && up_tags) {
    unsigned of = TAG_FRAME(up_tags[0]), os = TAG_STEP(up_tags[0]);
    int have = t->up_short >= 0 ? t->up_short : NBEAT;
    int brk = have;
    if (have > 0 && TAG_BEAT(up_tags[0], up_tags[1]) != 0) {
      beat_err = 1;
      brk = 0;
    }
    for (int i = 1; i < have && brk == have; i++) {
      const int *g = &up_tags[2 * i];
      if (TAG_FRAME(g[0]) != of || TAG_STEP(g[0]) != os) {
        tag_err = 1;
        brk = i;
      } else if (TAG_BEAT(g[0], g[1]) != (unsigned)i) {
        beat_err = 1;
        brk = i;
      }
    }
    if (t->ovf_beat >= 0 && t->ovf_beat < brk) {
      brk = t->ovf_beat;
      tag_err = beat_err = 0;
      cnt_add(t, 30, count ? 1 : 0);
    }
    paired_to = (have > 0 && of == frame && os == step) ? brk : 0;
    /* An older step without a break pairs with nothing and is never
     * discarded as a whole, so every local beat waits out its limit. Beats
     * past a cut wait likewise. */
    if (t->up_short >= 0) {
      alone = NBEAT - paired_to;
      if (count && have > 0 && have < NBEAT) t->short_pending = 1;
    } else {
      if (brk == NBEAT && step_older(of, os, frame, step)) alone = NBEAT;
      /* the next upstream beat 0 ends a short step with one beat error */
      if (count && t->short_pending) {
        cnt_add(t, 29, 1);
        t->short_pending = 0;
      }
    }
  }
  const signed char *timed = (use_up && up_tags && t->timed_valid) ? t->timed : NULL;
  if (timed) {
    alone = 0;
    for (int b = 0; b < NBEAT; b++) alone += timed[b] == CASC_COUNTED;
  }
  if (count) {
    t->ovf_beat = -1;
    t->up_short = -1;
    if (t->timed_valid) t->casc_carry = t->timed_carry;
    t->timed_valid = 0;
  }
  if (t->position != 0 && t->ann_valid && t->ann_frame != frame) t->ann_valid = 0;
  for (int b = 0; b < NBEAT; b++) {
    int paired = timed ? timed[b] == CASC_PAIRED : b < paired_to;
    int lo = t->tags[2 * b], hi = t->tags[2 * b + 1];
    int degraded = (int)TAG_DEGRADED(hi);
    for (int k = 0; k < 4; k++) {
      long long v = t->beats[4 * b + k];
      if (paired) v += up[4 * b + k];
      t->casc[4 * b + k] = gdb_ref_sat(v, 24, &sat);
    }
    if (t->position != 0) {
      if (paired && up_tags) {
        int uh = up_tags[2 * b + 1];
        degraded |= (int)TAG_DEGRADED(uh);
        if (TAG_BANK(uh) != TAG_BANK(hi)) bank_err = 1;
        if (TAG_CAL(uh) != TAG_CAL(hi)) {
          degraded = 1;
          cal_err = 1;
        }
        if (TAG_SWAP(uh) && step >= GDB_ANNOUNCE_FIRST_STEP) {
          t->ann_valid = 1;
          t->ann_bank = (int)TAG_SWAP_BANK(uh);
          t->ann_frame = frame;
        }
      } else if (use_up && !paired) {
        degraded = 1;
      }
      hi &= ~(3 << (TAG_HI_BANK + 1));
      if (t->ann_valid)
        hi |= (1 << (TAG_HI_BANK + 1)) | (t->ann_bank << (TAG_HI_BANK + 2));
    }
    hi |= degraded << (TAG_HI_BANK + 3);
    any_degraded |= degraded;
    t->out_tags[2 * b] = lo;
    t->out_tags[2 * b + 1] = hi;
  }
  if (!count) return;
  cnt_add(t, 26, sat);
  cnt_add(t, 27, tag_err);
  cnt_add(t, 28, bank_err);
  cnt_add(t, 29, beat_err);
  cnt_add(t, 31, alone);
  cnt_add(t, 47, cal_err);
  if (t->role == 2) cnt_add(t, 33, any_degraded);
}

/* ensure the previous step finished its cascade and synthesis */
static void finish_step(tile_t *t)
{
  if (t->m < 0) return;
  if (!t->casc_done) {
    run_cascade(t, NULL, NULL, 1);
    t->casc_done = 1;
  }
  if (!t->feed_done) {
    run_switch_synth(t);
    t->feed_done = 1;
  }
}

void gdb_tile_step(void *vt, const int raw_iq[NE * UM * 2])
{
  tile_t *t = (tile_t *)vt;
  gdb_tile_strobe(t);
  finish_step(t);
  long long m = t->nsteps++;
  t->m = m;
  int sim = (int)(m & 255);
  if (sim == 0 && m > 0) {
    int preset = t->preset_armed;
    if (preset) {
      t->cur_frame = t->frame_preset;
      t->preset_armed = 0;
      if (t->armed) sched_cancel(t);
    } else {
      t->cur_frame++;
    }
    cal_frame_start(t, t->cur_frame, preset);
  }
  t->step_set = t->cal_set;
  /* ingress */
  int gsat = 0;
  for (int e = 0; e < NE; e++) {
    int en = (t->lane_en >> e) & 1;
    for (int s = 0; s < UM; s++) {
      long long n = (long long)UM * m + s;
      int xi = 0, xq = 0;
      if (en) {
        xi = sext((unsigned)raw_iq[(e * UM + s) * 2], 14);
        xq = sext((unsigned)raw_iq[(e * UM + s) * 2 + 1], 14);
        if (xi == -8192 || xi == 8191 || xq == -8192 || xq == 8191)
          cnt_add(t, e, 1);
      }
      t->xi[e][n % XH] = xi;
      t->xq[e][n % XH] = xq;
      long long nd = n - t->act_delay[e];
      long long di = 0, dq = 0;
      if (nd >= 0) {
        di = t->xi[e][nd % XH];
        dq = t->xq[e][nd % XH];
      }
      long long gi = t->act_gain_i[e], gq = t->act_gain_q[e];
      t->yi[e][n % YH] = gdb_ref_rs(di * gi - dq * gq, 12, 16, &gsat);
      t->yq[e][n % YH] = gdb_ref_rs(di * gq + dq * gi, 12, 16, &gsat);
    }
  }
  cnt_add(t, 16, gsat);
  /* analysis filter, FFT and fine delay */
  int psat = 0, fsat = 0, dsat = 0;
  for (int e = 0; e < NE; e++) {
    for (int r = 0; r < UK; r++) {
      int p = (UM - 1 - r) & (UK - 1);
      long long j = (r < UM) ? (long long)UM * m + r : (long long)UM * m + r - UK;
      long long si = 0, sq = 0;
      for (int tp = 0; tp < GDB_USER_TAPS; tp++) {
        long long n = j - (long long)UK * tp;
        if (n < 0) break;
        long long c = t->h[UK * tp + p];
        si += c * t->yi[e][n % YH];
        sq += c * t->yq[e][n % YH];
      }
      t->u[e][2 * r] = gdb_ref_rs(si, 17, 18, &psat);
      t->u[e][2 * r + 1] = gdb_ref_rs(sq, 17, 18, &psat);
    }
    int out[2 * UK];
    fsat += gdb_ref_fft_a(t->u[e], (int)t->fft_a_scale, sim, out);
    for (int i = 0; i < UK; i++) {
      int k = gdb_ref_bitrev(i, GDB_FFT_A_STAGES);
      t->X[e][2 * k] = out[2 * i];
      t->X[e][2 * k + 1] = out[2 * i + 1];
    }
    int fdelay = t->fdelay[t->step_set][e];
    for (int k = 0; k < UK; k++) {
      int32_t zi, zq;
      int sat;
      gdb_model_fdly(t->X[e][2 * k], t->X[e][2 * k + 1], k, fdelay, &zi, &zq, &sat);
      t->Z[e][2 * k] = zi;
      t->Z[e][2 * k + 1] = zq;
      dsat += sat;
    }
  }
  t->cal_in_flight = 0;
  cnt_add(t, 19, psat);
  cnt_add(t, 20, fsat);
  cnt_add(t, 46, dsat);
  /* beamformer */
  unsigned frame = t->cur_frame;
  sched_step_start(t, frame, sim);
  int B = t->active_bank;
  t->bank_of_step = B;
  int bsat = 0;
  long long wsec = 0, wded = 0, msec = 0, mded = 0;
  for (int s = 0; s < NSLOT; s++) {
    u64 md;
    int st = gdb_ref_secded_decode(t->map[B][s], 36, &md);
    t->slot_st[s] = st;
    t->slot_map[s] = md;
    if (st == 1) msec++;
    if (st == 2) mded++;
    int zi = 0, zq = 0;
    if (st != 2 && ((md >> 35) & 1)) {
      int k = (int)((md >> 27) & 0xFF);
      long long ai = 0, aq = 0;
      for (int e = 0; e < NE; e++) {
        u64 wd;
        int ws = gdb_ref_secded_decode(t->wgt[B][s][e], 32, &wd);
        if (ws == 1) wsec++;
        if (ws == 2) {
          wded++;
          continue;
        }
        long long wi = sext((unsigned)(wd & 0xFFFF), 16);
        long long wq = sext((unsigned)((wd >> 16) & 0xFFFF), 16);
        long long xi = t->Z[e][2 * k], xq = t->Z[e][2 * k + 1];
        ai += xi * wi - xq * wq;
        aq += xi * wq + xq * wi;
      }
      zi = gdb_ref_rs(ai, 15, 24, &bsat);
      zq = gdb_ref_rs(aq, 15, 24, &bsat);
    }
    t->beats[(s >> 1) * 4 + (s & 1) * 2] = zi;
    t->beats[(s >> 1) * 4 + (s & 1) * 2 + 1] = zq;
  }
  for (int i = 0; i < NBEAT; i++) {
    t->tags[2 * i] = (int)((frame & 0xFFFF) | ((unsigned)sim << 16) |
                           (((unsigned)i & 0xFF) << 24));
    t->tags[2 * i + 1] = (int)(((unsigned)i >> 8) | ((unsigned)B << TAG_HI_BANK) |
                               ((unsigned)t->announce_step << (TAG_HI_BANK + 1)) |
                               ((unsigned)(t->announce_step & t->arm_bank) << (TAG_HI_BANK + 2)) |
                               ((unsigned)t->degraded << (TAG_HI_BANK + 3)) |
                               ((unsigned)t->step_set << (TAG_HI_BANK + 4)));
  }
  cnt_add(t, 21, bsat);
  cnt_add(t, 22, wsec);
  cnt_add(t, 23, wded);
  cnt_add(t, 24, msec);
  cnt_add(t, 25, mded);
  t->casc_done = 0;
  t->feed_done = 0;
}

void gdb_tile_local(void *vt, int beats[NBEAT * 4], int tags[NBEAT * 2])
{
  tile_t *t = (tile_t *)vt;
  if (beats) memcpy(beats, t->beats, sizeof(t->beats));
  if (tags) memcpy(tags, t->tags, sizeof(t->tags));
}

void gdb_tile_up_overflow(void *vt, int beat) { ((tile_t *)vt)->ovf_beat = beat; }
void gdb_tile_up_short(void *vt, int beats) { ((tile_t *)vt)->up_short = beats; }

/* ---------------------------------------------------------------------------
 * Beat timing of the cascade (datasheet 3.5)
 * ------------------------------------------------------------------------- */
/* Latencies of interface section 5, in cycles from the nominal cycle of a
 * local beat and from the take of an upstream beat */
#define CSC_LOCAL_IN   (-4) /* local beat enters the local FIFO */
#define CSC_LOCAL_HEAD (-1) /* local beat first at the local FIFO head */
#define CSC_UP_HEAD    3    /* upstream beat first at the upstream FIFO head */

/* latest cycle up to c in which a beat of up was taken, from beat *next on;
 * the beats of a step are taken in order */
static long long up_taken(const long long *up, int *next, long long c, long long last)
{
  if (!up) return last;
  while (*next < NBEAT && up[*next] >= 0 && up[*next] <= c) (*next)++;
  return *next > 0 && up[*next - 1] > last ? up[*next - 1] : last;
}

/* beats of a step that entered the local FIFO in cycles up to c */
static long long local_in(long long nominal0, long long c)
{
  long long n = c - (nominal0 + CSC_LOCAL_IN) + 1;
  return n < 0 ? 0 : n > NBEAT ? NBEAT : n;
}

int gdb_tile_casc_time(void *vt, const int *up_tags, const gdb_casc_time_t *tm)
{
  tile_t *t = (tile_t *)vt;
  unsigned frame = TAG_FRAME(t->tags[0]), step = TAG_STEP(t->tags[0]);
  unsigned of = TAG_FRAME(up_tags[0]), os = TAG_STEP(up_tags[0]);
  int older;

  /* whole steps of the local step or an older one */
  if (t->position == 0 || t->ovf_beat >= 0) return -1;
  for (int i = t->up_short < 0 ? NBEAT : t->up_short; i < NBEAT; i++)
    if (tm->up[i] >= 0) return -1;
  for (int i = 0; i < NBEAT; i++) {
    const int *g = &up_tags[2 * i];
    if (TAG_FRAME(g[0]) != of || TAG_STEP(g[0]) != os || TAG_BEAT(g[0], g[1]) != (unsigned)i)
      return -1;
  }
  older = step_older(of, os, frame, step);
  if (!older && (of != frame || os != step)) return -1;

  /* Upstream FIFO in take order: the previous step's beats that have not
   * left its head, this step's, then beat 0 of the next step */
  const casc_carry_t *carry = &t->casc_carry;
  int seg = tm->prev_up && carry->up_next < NBEAT ? 0 : 1;
  int idx = seg == 0 ? carry->up_next : 0;
  long long up_left = carry->up_left;

  long long c = tm->local0 + CSC_LOCAL_HEAD;
  if (carry->free > c) c = carry->free;
  long long head_at = c;
  long long absent_at = carry->absent_at;
  int h = 0, prev_taken = 0, taken = 0;
  while (h < NBEAT) {
    if (c > tm->known) return 0;

    /* last take before this cycle, which ends an absence marked before it */
    long long last = up_taken(tm->prev_up, &prev_taken, c - 1, LLONG_MIN);
    last = up_taken(tm->up, &taken, c - 1, last);
    if (tm->next_up0 >= 0 && tm->next_up0 <= c - 1) last = tm->next_up0;
    if (last >= absent_at) absent_at = LLONG_MIN;

    /* the window of beat 0 is judged again in every cycle it waits */
    int window = h == 0 && last != LLONG_MIN && last >= c - GDB_CSC_GAP_WINDOW;
    int wait = absent_at == LLONG_MIN || window;

    /* a stream that stopped inside a step goes on with the next step */
    if (seg == 0 && tm->prev_up[idx] < 0 && tm->up[0] >= 0 && tm->up[0] <= c) {
      seg = 1;
      idx = 0;
    }
    if (seg < 2 && (seg == 0 ? tm->prev_up[idx] : tm->up[idx]) < 0 && tm->next_up0 >= 0 &&
        tm->next_up0 <= c) {
      seg = 2;
      idx = 0;
    }

    /* upstream FIFO head and its age against the local head */
    long long up_cycle = seg == 0 ? tm->prev_up[idx] : seg == 1 ? tm->up[idx] : tm->next_up0;
    int up_here = up_cycle >= 0 && up_cycle + CSC_UP_HEAD <= c && up_left < c;
    int up_older = seg == 0 || (seg == 1 && (older || idx < h));
    int up_same = seg == 1 && !older && idx == h;

    /* expired on the wait limit or the full local FIFO */
    long long held = local_in(tm->local0, c - 1) - h;
    if (tm->next_local0 >= 0) held += local_in(tm->next_local0, c - 1);
    int expired = c - head_at >= GDB_CSC_WAIT || held >= GDB_CSC_WAIT;

    /* decision table of datasheet 3.5, first row that applies */
    int mode = -1;
    if (up_here && up_same) {
      mode = CASC_PAIRED;
    } else if (up_here && up_older) {
      if (expired) mode = CASC_COUNTED;
    } else if (up_here) {
      mode = CASC_ALONE;
    } else if (expired || !wait) {
      mode = CASC_COUNTED;
      absent_at = c;
    }

    /* the upstream head leaves when paired or discarded */
    if (up_here && (up_same || up_older)) {
      up_left = c;
      if (++idx == NBEAT) {
        seg++;
        idx = 0;
      }
    }
    c++;
    if (mode < 0) continue;
    t->timed[h++] = (signed char)mode;
    head_at = c > tm->local0 + CSC_LOCAL_HEAD + h ? c : tm->local0 + CSC_LOCAL_HEAD + h;
    if (head_at > c) c = head_at;
  }

  /* the previous step's beats taken must have left by this step's end */
  if (seg == 0 && tm->prev_up[idx] >= 0) return -1;
  t->timed_carry = (casc_carry_t){c, absent_at, seg == 0 ? 0 : seg == 1 ? idx : NBEAT, up_left};
  t->timed_valid = 1;
  return 1;
}

/* only the lanes of the first overflow cycle count (datasheet 3.1) */
void gdb_tile_lane_full(void *vt, int lane, long long cycle)
{
  tile_t *t = (tile_t *)vt;
  if (lane < 0 || lane >= NE || !((t->lane_en >> lane) & 1u)) return;
  if (!t->lane_full_seen) {
    t->lane_full_seen = 1;
    t->lane_full_cycle = cycle;
    t->acquired = 0;
  }
  if (cycle == t->lane_full_cycle) cnt_add(t, 18, 1);
}

void gdb_tile_cascade(void *vt, const int *upstream, int out[NBEAT * 4])
{
  gdb_tile_cascade_tags(vt, upstream, NULL, out, NULL);
}

void gdb_tile_cascade_tags(void *vt, const int *upstream, const int *up_tags,
                           int out[NBEAT * 4], int out_tags[NBEAT * 2])
{
  tile_t *t = (tile_t *)vt;
  if (t->m >= 0 && !t->feed_done) {
    run_cascade(t, upstream, up_tags, !t->casc_done);
    t->casc_done = 1;
  }
  if (out) memcpy(out, t->casc, sizeof(t->casc));
  if (out_tags) memcpy(out_tags, t->out_tags, sizeof(t->out_tags));
}

static void run_switch_synth(tile_t *t)
{
  long long m = t->m;
  int par = (int)(m & 1);
  int B = t->bank_of_step;
  int ssat = 0;
  int slot_v[NTRAF * 2];
  int slot_w[NTRAF];
  memset(t->zeroed, 0, sizeof(t->zeroed));
  if (t->role != 2) {
    memset(t->feed, 0, sizeof(t->feed));
    memset(t->V, 0, sizeof(t->V));
    return;
  }
  /* gain of every traffic slot that writes */
  for (int s = 0; s < NTRAF; s++) {
    u64 md = t->slot_map[s];
    slot_w[s] = (t->slot_st[s] != 2) && ((md >> 35) & 1);
    if (!slot_w[s]) continue;
    long long G = sext((unsigned)(md & 0xFFFF), 16);
    long long ci = t->casc[(s >> 1) * 4 + (s & 1) * 2];
    long long cq = t->casc[(s >> 1) * 4 + (s & 1) * 2 + 1];
    slot_v[2 * s] = gdb_ref_rs(ci * G, 18, 18, &ssat);
    slot_v[2 * s + 1] = gdb_ref_rs(cq * G, 18, 18, &ssat);
  }
  cnt_add(t, 34, ssat);
  for (int b = 0; b < NBIN; b++) {
    int owner = t->bin_owner[B][b];
    int vi = 0, vq = 0;
    if (owner >= 0) {
      u64 md = t->slot_map[owner];
      if (slot_w[owner] && (int)((md >> 16) & 0x7FF) == b) {
        vi = slot_v[2 * owner];
        vq = slot_v[2 * owner + 1];
        if ((b & 1) && par) {
          vi = -vi;
          vq = -vq;
        }
      } else {
        /* owned, but its slot wrote nothing in this step (a double-bit map
         * error, for example): the bin reads zero */
        t->zeroed[b] = 1;
      }
    }
    t->V[2 * b] = vi;
    t->V[2 * b + 1] = vq;
  }
  int zs = (int)(m % ZH);
  int fsat = gdb_ref_fft_s(t->V, (int)t->fft_s_scale, t->z[zs]);
  cnt_add(t, 35, fsat);
  int osat = 0;
  for (int n = 0; n < HOP; n++) {
    long long si = 0, sq = 0;
    for (int j = 0; j < GDB_FEED_PRODS; j++) {
      if (m - j < 0) break;
      const int *z = t->z[(m - j) % ZH];
      int idx = n + HOP * (j & 1);
      long long c = t->g[n + HOP * j];
      si += c * z[2 * idx];
      sq += c * z[2 * idx + 1];
    }
    t->feed[2 * n] = gdb_ref_rs(si, 18, 16, &osat);
    t->feed[2 * n + 1] = gdb_ref_rs(sq, 18, 16, &osat);
  }
  cnt_add(t, 36, osat);
}

void gdb_tile_feeder(void *vt, int out[HOP * 2], int zeroed_bins[NBIN])
{
  tile_t *t = (tile_t *)vt;
  if (t->m >= 0 && !t->feed_done) {
    if (!t->casc_done) {
      run_cascade(t, NULL, NULL, 1);
      t->casc_done = 1;
    }
    run_switch_synth(t);
    t->feed_done = 1;
  }
  if (out) memcpy(out, t->feed, sizeof(t->feed));
  if (zeroed_bins) memcpy(zeroed_bins, t->zeroed, sizeof(t->zeroed));
}

unsigned long long gdb_tile_counter(void *vt, int index)
{
  tile_t *t = (tile_t *)vt;
  if (index < 0 || index >= GDB_NUM_COUNTERS) return 0;
  return t->cnt[index];
}

/* ---------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
void gdb_tile_user_sub_sample(void *vt, int elem, int sub, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  *i = t->Z[elem % NE][2 * (sub & (UK - 1))];
  *q = t->Z[elem % NE][2 * (sub & (UK - 1)) + 1];
}

void gdb_tile_fft_sub_sample(void *vt, int elem, int sub, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  *i = t->X[elem % NE][2 * (sub & (UK - 1))];
  *q = t->X[elem % NE][2 * (sub & (UK - 1)) + 1];
}

void gdb_tile_pfb_sample(void *vt, int elem, int r, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  *i = t->u[elem % NE][2 * (r & (UK - 1))];
  *q = t->u[elem % NE][2 * (r & (UK - 1)) + 1];
}

void gdb_tile_ingress_sample(void *vt, int elem, int s, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  long long n = (long long)UM * (t->m < 0 ? 0 : t->m) + (s & (UM - 1));
  *i = t->yi[elem % NE][n % YH];
  *q = t->yq[elem % NE][n % YH];
}

void gdb_tile_switch_bin(void *vt, int bin, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  *i = t->V[2 * (bin & (NBIN - 1))];
  *q = t->V[2 * (bin & (NBIN - 1)) + 1];
}

void gdb_tile_ifft_sample(void *vt, int n, int *i, int *q)
{
  tile_t *t = (tile_t *)vt;
  const int *z = t->z[(t->m < 0 ? 0 : t->m) % ZH];
  *i = z[2 * (n & (NBIN - 1))];
  *q = z[2 * (n & (NBIN - 1)) + 1];
}

int gdb_tile_map_word(void *vt, int bank, int slot, unsigned long long *word)
{
  tile_t *t = (tile_t *)vt;
  return gdb_ref_secded_decode(t->map[bank & 1][slot % NSLOT], 36, word);
}

unsigned long long gdb_tile_map_code(void *vt, int bank, int slot)
{
  return ((tile_t *)vt)->map[bank & 1][slot % NSLOT];
}

unsigned long long gdb_tile_wgt_code(void *vt, int bank, int slot, int elem)
{
  return ((tile_t *)vt)->wgt[bank & 1][slot % NSLOT][elem % NE];
}

unsigned long long gdb_tile_shadow_code(void *vt, int bank, int slot)
{
  return ((tile_t *)vt)->shadow[bank & 1][slot % NTRAF];
}

int gdb_tile_shadow_rebuild(void *vt, int bank, int slot)
{
  tile_t *t = (tile_t *)vt;
  u64 sh, map;
  bank &= 1;
  slot %= NTRAF;
  if (gdb_ref_secded_decode(t->shadow[bank][slot], 32, &sh) != 2) return 0;
  if (gdb_ref_secded_decode(t->map[bank][slot], 36, &map) == 2) return 0;
  t->shadow[bank][slot] =
      gdb_ref_secded_encode((((map >> 35) & 1) << 11) | ((map >> 16) & 0x7FF), 32);
  return 1;
}

int gdb_tile_bin_owner(void *vt, int bank, int bin)
{
  return ((tile_t *)vt)->bin_owner[bank & 1][bin & (NBIN - 1)];
}

int gdb_tile_bank_valid(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return t->bank_valid[0] | (t->bank_valid[1] << 1);
}

int gdb_tile_active_bank(void *vt) { return ((tile_t *)vt)->active_bank; }

int gdb_tile_chain(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return t->position | (t->length << 4) | (t->role << 8) | (t->offset << 16);
}

unsigned gdb_tile_reg_ecc_inject(void *vt) { return ((tile_t *)vt)->ecc_inject; }

unsigned gdb_tile_reg_hop_latency(void *vt) { return ((tile_t *)vt)->hop_latency; }

unsigned gdb_tile_frame(void *vt) { return ((tile_t *)vt)->cur_frame; }

unsigned gdb_tile_next_frame(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return t->numbered ? t->cur_frame + 1u : 0u;
}

int gdb_tile_step_num(void *vt)
{
  tile_t *t = (tile_t *)vt;
  return (int)((t->m < 0 ? 0 : t->m) & 255);
}

int gdb_tile_coef_user(void *vt, int idx) { return ((tile_t *)vt)->h[idx % GDB_USER_COEFS]; }

int gdb_tile_coef_feeder(void *vt, int idx)
{
  return ((tile_t *)vt)->g[idx % GDB_FEED_COEFS];
}
