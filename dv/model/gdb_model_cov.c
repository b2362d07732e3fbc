/* -----------------------------------------------------------------------------
 * gdb_model_cov.c : covariance estimation reference model
 * -----------------------------------------------------------------------------
 */
#include "gdb_model_cov.h"
#include "gdb_dims.h"

#include <stdlib.h>
#include <string.h>

#define GDB_ST_OK           0x01
#define GDB_ST_BAD_FIELD    0x03
#define GDB_ST_ABORTED      0x11
#define GDB_ST_MAP_MISMATCH 0x12

#define MIN_SLOTS   2
#define SLOT_FIELD  0xFFFu
#define FRAME_FIELD 0xFFu
#define PAGE_BYTES  0x1000u
#define BEAT_BYTES  16u
#define BURST_BEATS 16
#define STEPS       256

typedef unsigned long long u64;

typedef struct {
  int state;
  int first_slot, slots, frames, pairs;
  /* window */
  unsigned first_frame;
  int first_bank, first_cal;
  int bank_changed, cal_changed;
  int status;
  unsigned samples, degraded;
  u64 re[GDB_COV_MAX_PAIRS];
  u64 im[GDB_COV_MAX_PAIRS];
  /* step in progress */
  int step_valid;
  unsigned step_frame, step_num;
  int step_check;
  int step_sub;
  int last_bank, have_last_bank;
  unsigned seen;
  int xi[GDB_COV_MAX_SLOTS];
  int xq[GDB_COV_MAX_SLOTS];
} cov_t;

static int sext(unsigned v, int w)
{
  unsigned m = 1u << (w - 1);
  v &= (1u << w) - 1;
  return (int)((v ^ m) - m);
}

static int pairs_of(int slots) { return slots * (slots + 1) / 2; }

void *gdb_cov_new(void) { return calloc(1, sizeof(cov_t)); }

void gdb_cov_free(void *c) { free(c); }

/* ---------------------------------------------------------------------------
 * Descriptor checks
 * ------------------------------------------------------------------------- */
int gdb_cov_check(const unsigned desc[8], int busy, int num_slots)
{
  if ((desc[0] >> 8) != 0) return GDB_ST_BAD_FIELD;

  /* unused bits of words 1 to 6 */
  if ((desc[1] & ~SLOT_FIELD) != 0 || (desc[2] & ~SLOT_FIELD) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[3] & ~FRAME_FIELD) != 0) return GDB_ST_BAD_FIELD;
  if (desc[5] != 0 || desc[6] != 0) return GDB_ST_BAD_FIELD;

  /* ranges */
  int first = (int)desc[1], last = (int)desc[2];
  if (last < first + 1) return GDB_ST_BAD_FIELD;
  if (last - first + 1 > GDB_COV_MAX_SLOTS) return GDB_ST_BAD_FIELD;
  if (last > num_slots - 1) return GDB_ST_BAD_FIELD;
  if (desc[3] == 0) return GDB_ST_BAD_FIELD;

  /* result address */
  unsigned bytes = BEAT_BYTES * (1u + (unsigned)pairs_of(last - first + 1));
  if ((desc[4] & (BEAT_BYTES - 1)) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[4] & (PAGE_BYTES - 1)) + bytes > PAGE_BYTES) return GDB_ST_BAD_FIELD;

  if (busy) return GDB_ST_COV_BUSY;
  return GDB_ST_OK;
}

/* ---------------------------------------------------------------------------
 * Window
 * ------------------------------------------------------------------------- */
void gdb_cov_arm(void *vc, int first_slot, int slots, int frames)
{
  cov_t *c = (cov_t *)vc;
  memset(c, 0, sizeof(*c));
  if (slots < MIN_SLOTS) slots = MIN_SLOTS;
  if (slots > GDB_COV_MAX_SLOTS) slots = GDB_COV_MAX_SLOTS;
  c->state = GDB_COV_ARMED;
  c->first_slot = first_slot;
  c->slots = slots;
  c->pairs = pairs_of(slots);
  c->frames = frames & (int)FRAME_FIELD;
  c->status = GDB_ST_OK;
}

static void close_window(cov_t *c, int status)
{
  if (status != GDB_ST_OK) c->status = status;
  c->state = GDB_COV_DONE;
}

/* Products of one step, all pairs at once; the first step sets the sums */
static void integrate(cov_t *c)
{
  int k = 0;
  for (int a = 0; a < c->slots; a++)
    for (int b = a; b < c->slots; b++, k++) {
      long long re = (long long)c->xi[a] * c->xi[b] + (long long)c->xq[a] * c->xq[b];
      long long im = (long long)c->xq[a] * c->xi[b] - (long long)c->xi[a] * c->xq[b];
      if (c->samples == 0) {
        c->re[k] = (u64)re;
        c->im[k] = (u64)im;
      } else {
        c->re[k] += (u64)re;
        c->im[k] += (u64)im;
      }
    }
  c->samples++;
}

void gdb_cov_beat(void *vc, unsigned tag_lo, unsigned tag_hi,
                  unsigned long long map0, unsigned long long map1, int i0,
                  int q0, int i1, int q1)
{
  cov_t *c = (cov_t *)vc;
  unsigned frame = tag_lo & 0xFFFF;
  unsigned step = (tag_lo >> 16) & 0xFF;
  unsigned beat = ((tag_lo >> 24) & 0xFF) | ((tag_hi & ((1u << GDB_TAG_HI_BANK) - 1u)) << 8);
  int bank = (int)((tag_hi >> GDB_TAG_HI_BANK) & 1);
  int degraded = (int)((tag_hi >> (GDB_TAG_HI_BANK + 3)) & 1);
  int cal = (int)((tag_hi >> GDB_TAG_HI_CAL) & 1);

  if (c->state == GDB_COV_ARMED) {
    if (step != 0 || beat != 0) return;
    c->state = GDB_COV_OPEN;
    c->first_frame = frame;
    c->first_bank = bank;
    c->first_cal = cal;
  }
  if (c->state != GDB_COV_OPEN) return;

  /* a frame outside the window closes it before the beat counts */
  if (((frame - c->first_frame) & 0xFFFF) >= (unsigned)c->frames) {
    close_window(c, GDB_ST_OK);
    return;
  }

  int last_slot = c->first_slot + c->slots - 1;
  int first_beat = c->first_slot >> 1;
  int last_beat = last_slot >> 1;
  if ((int)beat < first_beat || (int)beat > last_beat) return;

  /* first named beat of a step */
  if (!c->step_valid || c->step_frame != frame || c->step_num != step ||
      (int)beat == first_beat) {
    c->step_valid = 1;
    c->step_frame = frame;
    c->step_num = step;
    c->seen = 0;
    c->step_check = !c->have_last_bank || bank != c->last_bank;
    c->last_bank = bank;
    c->have_last_bank = 1;
  }

  if (bank != c->first_bank) c->bank_changed = 1;
  if (cal != c->first_cal) c->cal_changed = 1;
  if (degraded) c->degraded++;

  for (int lane = 0; lane < 2; lane++) {
    int slot = (int)beat * 2 + lane;
    int role = slot - c->first_slot;
    if (role < 0 || role >= c->slots) continue;
    unsigned long long map = lane ? map1 : map0;
    int valid = (int)((map >> 35) & 1);
    int sub = (int)((map >> 27) & 0xFF);
    if (role == 0) c->step_sub = sub;
    if (c->step_check && (!valid || sub != c->step_sub)) c->status = GDB_ST_MAP_MISMATCH;
    c->xi[role] = sext((unsigned)(lane ? i1 : i0), 24);
    c->xq[role] = sext((unsigned)(lane ? q1 : q0), 24);
    c->seen |= 1u << role;
  }

  if ((int)beat == last_beat) {
    if (c->seen == (1u << c->slots) - 1u) integrate(c);
    c->step_valid = 0;
    if (step == STEPS - 1 &&
        ((frame - c->first_frame) & 0xFFFF) == (unsigned)c->frames - 1)
      close_window(c, GDB_ST_OK);
    else if (c->samples == (unsigned)c->frames * STEPS)
      close_window(c, GDB_ST_OK);
  }
}

void gdb_cov_disable(void *vc)
{
  cov_t *c = (cov_t *)vc;
  if (c->state == GDB_COV_ARMED || c->state == GDB_COV_OPEN)
    close_window(c, GDB_ST_ABORTED);
}

int gdb_cov_state(void *vc) { return ((cov_t *)vc)->state; }

/* ---------------------------------------------------------------------------
 * Result block and its bursts
 * ------------------------------------------------------------------------- */
static void put_u(unsigned char *p, u64 v, int bytes)
{
  for (int b = 0; b < bytes; b++) p[b] = (unsigned char)(v >> (8 * b));
}

int gdb_cov_block(void *vc, unsigned char *block)
{
  cov_t *c = (cov_t *)vc;
  if (c->state != GDB_COV_DONE) return 0;
  int bytes = (int)BEAT_BYTES * (1 + c->pairs);
  memset(block, 0, (size_t)bytes);
  block[0] = (unsigned char)c->status;
  block[1] = (unsigned char)((c->bank_changed & 1) | ((c->cal_changed & 1) << 1));
  block[2] = (unsigned char)c->slots;
  put_u(block + 4, (u64)c->first_slot, 2);
  put_u(block + 6, c->first_frame, 2);
  put_u(block + 8, c->samples, 4);
  put_u(block + 12, c->degraded, 4);
  /* no integrated step leaves every entry at zero */
  for (int k = 0; k < c->pairs && c->samples != 0; k++) {
    put_u(block + BEAT_BYTES * (k + 1), c->re[k], 8);
    put_u(block + BEAT_BYTES * (k + 1) + 8, c->im[k], 8);
  }
  return bytes;
}

int gdb_cov_bursts(void *vc, unsigned addr, unsigned *burst_addr,
                   unsigned *burst_beats, int max)
{
  cov_t *c = (cov_t *)vc;
  int count = 0;
  if (c->state == GDB_COV_IDLE) return 0;
  for (int k = 0; k < c->pairs; k += BURST_BEATS) {
    int beats = c->pairs - k < BURST_BEATS ? c->pairs - k : BURST_BEATS;
    if (count < max) {
      burst_addr[count] = addr + BEAT_BYTES * (unsigned)(k + 1);
      burst_beats[count] = (unsigned)beats;
    }
    count++;
  }
  if (count < max) {
    burst_addr[count] = addr;
    burst_beats[count] = 1;
  }
  return count + 1;
}

int gdb_cov_status(void *vc) { return ((cov_t *)vc)->status; }
unsigned gdb_cov_samples(void *vc) { return ((cov_t *)vc)->samples; }

long long gdb_cov_re(void *vc, int k)
{
  cov_t *c = (cov_t *)vc;
  if (k < 0 || k >= c->pairs || c->samples == 0) return 0;
  return (long long)c->re[k];
}

long long gdb_cov_im(void *vc, int k)
{
  cov_t *c = (cov_t *)vc;
  if (k < 0 || k >= c->pairs || c->samples == 0) return 0;
  return (long long)c->im[k];
}
