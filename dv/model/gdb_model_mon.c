/* -----------------------------------------------------------------------------
 * gdb_model_mon.c : monitor beam and stats block reference model
 * -----------------------------------------------------------------------------
 */
#include "gdb_model_mon.h"
#include "gdb_dims.h"

#include <stdlib.h>
#include <string.h>

#define GDB_ST_OK        0x01
#define GDB_ST_BAD_FIELD 0x03

#define MON_SLOTS     3
#define PAGE_BYTES    0x1000u
#define MAX_FIRST     (GDB_NSLOT - MON_SLOTS)
#define STEPS         256
#define LAST_BEAT     (GDB_NBEAT - 1)

typedef __int128 acc_t;

typedef struct {
  int state;
  int first_slot, sub, frames;
  /* window */
  unsigned first_frame;
  int first_bank;
  int bank_changed;
  int status;
  unsigned samples, degraded;
  acc_t power, ew_re, ew_im, ns_re, ns_im;
  /* step in progress */
  int step_valid;
  unsigned step_frame, step_num;
  int step_check;
  int last_bank;
  int have_last_bank;
  int seen;
  int si, sq, ei, eq, ni, nq;
} mon_t;

static int sext(unsigned v, int w)
{
  unsigned m = 1u << (w - 1);
  v &= (1u << w) - 1;
  return (int)((v ^ m) - m);
}

void *gdb_mon_new(void) { return calloc(1, sizeof(mon_t)); }

void gdb_mon_free(void *m) { free(m); }

/* ---------------------------------------------------------------------------
 * Descriptor checks
 * ------------------------------------------------------------------------- */
int gdb_mon_check(const unsigned desc[8], int busy)
{
  if ((desc[0] >> 8) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[1] >> GDB_SLOT_W) != 0 || desc[1] > MAX_FIRST) return GDB_ST_BAD_FIELD;
  if ((desc[2] >> GDB_SUB_W) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[3] >> 16) != 0 || desc[3] == 0) return GDB_ST_BAD_FIELD;
  if ((desc[4] & 0xF) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[4] & (PAGE_BYTES - 1)) + GDB_MON_BLOCK_BYTES > PAGE_BYTES) return GDB_ST_BAD_FIELD;
  if (desc[5] != 0 || desc[6] != 0) return GDB_ST_BAD_FIELD;
  if (busy) return GDB_ST_MON_BUSY;
  return GDB_ST_OK;
}

int gdb_stats_check(const unsigned desc[8])
{
  if ((desc[0] >> 8) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[1] & 0xF) != 0) return GDB_ST_BAD_FIELD;
  if ((desc[1] & (PAGE_BYTES - 1)) + GDB_STATS_BLOCK_BYTES > PAGE_BYTES) return GDB_ST_BAD_FIELD;
  if ((desc[2] >> 1) != 0) return GDB_ST_BAD_FIELD;
  for (int w = 3; w < 7; w++)
    if (desc[w] != 0) return GDB_ST_BAD_FIELD;
  return GDB_ST_OK;
}

/* ---------------------------------------------------------------------------
 * Window
 * ------------------------------------------------------------------------- */
void gdb_mon_arm(void *vm, int first_slot, int sub, int frames)
{
  mon_t *m = (mon_t *)vm;
  memset(m, 0, sizeof(*m));
  m->state = GDB_MON_ARMED;
  m->first_slot = first_slot;
  m->sub = sub & (GDB_USER_K - 1);
  m->frames = frames & 0xFFFF;
  m->status = GDB_ST_OK;
}

static void close_window(mon_t *m, int status)
{
  if (status != GDB_ST_OK) m->status = status;
  m->state = GDB_MON_DONE;
}

static int slot_mismatch(const mon_t *m, unsigned long long map)
{
  int valid = (int)((map >> 35) & 1);
  int sub = (int)((map >> 27) & 0xFF);
  return !valid || sub != m->sub;
}

/* Samples of one step, added once all three slots have arrived */
static void add_sample(mon_t *m)
{
  acc_t si = m->si, sq = m->sq;
  acc_t ei = m->ei, eq = m->eq;
  acc_t ni = m->ni, nq = m->nq;
  m->power += si * si + sq * sq;
  m->ew_re += si * ei + sq * eq;
  m->ew_im += sq * ei - si * eq;
  m->ns_re += si * ni + sq * nq;
  m->ns_im += sq * ni - si * nq;
  m->samples++;
}

void gdb_mon_beat(void *vm, unsigned tag_lo, unsigned tag_hi,
                  unsigned long long map0, unsigned long long map1, int i0,
                  int q0, int i1, int q1)
{
  mon_t *m = (mon_t *)vm;
  unsigned frame = tag_lo & 0xFFFF;
  unsigned step = (tag_lo >> 16) & 0xFF;
  unsigned beat = ((tag_lo >> 24) & 0xFF) | ((tag_hi & ((1u << GDB_TAG_HI_BANK) - 1u)) << 8);
  int bank = (int)((tag_hi >> GDB_TAG_HI_BANK) & 1);
  int degraded = (int)((tag_hi >> (GDB_TAG_HI_BANK + 3)) & 1);

  if (m->state == GDB_MON_ARMED) {
    if (step != 0 || beat != 0) return;
    m->state = GDB_MON_OPEN;
    m->first_frame = frame;
    m->first_bank = bank;
  }
  if (m->state != GDB_MON_OPEN) return;

  /* a frame outside the window closes it before the beat counts */
  if (((frame - m->first_frame) & 0xFFFF) >= (unsigned)m->frames) {
    close_window(m, GDB_ST_OK);
    return;
  }

  int first_beat = m->first_slot >> 1;
  int last_beat = (m->first_slot + MON_SLOTS - 1) >> 1;
  if ((int)beat < first_beat || (int)beat > last_beat) return;

  /* first monitored beat of a step */
  if (!m->step_valid || m->step_frame != frame || m->step_num != step ||
      (int)beat == first_beat) {
    m->step_valid = 1;
    m->step_frame = frame;
    m->step_num = step;
    m->seen = 0;
    m->step_check = !m->have_last_bank || bank != m->last_bank;
    m->last_bank = bank;
    m->have_last_bank = 1;
  }

  if (bank != m->first_bank) m->bank_changed = 1;
  if (degraded) m->degraded++;

  for (int lane = 0; lane < 2; lane++) {
    int slot = (int)beat * 2 + lane;
    int role = slot - m->first_slot;
    if (role < 0 || role >= MON_SLOTS) continue;
    unsigned long long map = lane ? map1 : map0;
    int vi = sext((unsigned)(lane ? i1 : i0), 24);
    int vq = sext((unsigned)(lane ? q1 : q0), 24);
    if (m->step_check && slot_mismatch(m, map)) m->status = GDB_ST_MAP_MISMATCH;
    if (role == 0) {
      m->si = vi;
      m->sq = vq;
    } else if (role == 1) {
      m->ei = vi;
      m->eq = vq;
    } else {
      m->ni = vi;
      m->nq = vq;
    }
    m->seen |= 1 << role;
  }

  /* a preset that moves the frames back inside the window still ends it
   * after 256 N samples */
  if ((int)beat == last_beat) {
    if (m->seen == 7) add_sample(m);
    m->step_valid = 0;
    if (step == STEPS - 1 &&
        ((frame - m->first_frame) & 0xFFFF) == (unsigned)m->frames - 1)
      close_window(m, GDB_ST_OK);
    else if (m->samples == (unsigned)m->frames * STEPS)
      close_window(m, GDB_ST_OK);
  }
}

void gdb_mon_disable(void *vm)
{
  mon_t *m = (mon_t *)vm;
  if (m->state == GDB_MON_ARMED || m->state == GDB_MON_OPEN)
    close_window(m, GDB_ST_ABORTED);
}

int gdb_mon_state(void *vm) { return ((mon_t *)vm)->state; }

/* ---------------------------------------------------------------------------
 * Result block
 * ------------------------------------------------------------------------- */
static void put_u32(unsigned char *p, unsigned v)
{
  for (int b = 0; b < 4; b++) p[b] = (unsigned char)(v >> (8 * b));
}

static void put_acc(unsigned char *p, acc_t v)
{
  unsigned __int128 u = (unsigned __int128)v;
  for (int b = 0; b < 16; b++) p[b] = (unsigned char)(u >> (8 * b));
}

int gdb_mon_block(void *vm, unsigned char block[GDB_MON_BLOCK_BYTES])
{
  mon_t *m = (mon_t *)vm;
  memset(block, 0, GDB_MON_BLOCK_BYTES);
  if (m->state != GDB_MON_DONE) return 0;
  block[0] = (unsigned char)m->status;
  block[1] = (unsigned char)(m->bank_changed & 1);
  block[4] = (unsigned char)(m->first_frame & 0xFF);
  block[5] = (unsigned char)((m->first_frame >> 8) & 0xFF);
  put_u32(block + 8, m->samples);
  put_u32(block + 12, m->degraded);
  put_acc(block + 16, m->power);
  put_acc(block + 32, m->ew_re);
  put_acc(block + 48, m->ew_im);
  put_acc(block + 64, m->ns_re);
  put_acc(block + 80, m->ns_im);
  return 1;
}

double gdb_mon_acc(void *vm, int part)
{
  mon_t *m = (mon_t *)vm;
  switch (part) {
  case 0: return (double)m->power;
  case 1: return (double)m->ew_re;
  case 2: return (double)m->ew_im;
  case 3: return (double)m->ns_re;
  default: return (double)m->ns_im;
  }
}

unsigned gdb_mon_samples(void *vm) { return ((mon_t *)vm)->samples; }
unsigned gdb_mon_degraded(void *vm) { return ((mon_t *)vm)->degraded; }
int gdb_mon_status(void *vm) { return ((mon_t *)vm)->status; }
unsigned gdb_mon_first_frame(void *vm) { return ((mon_t *)vm)->first_frame; }

/* ---------------------------------------------------------------------------
 * Stats block
 * ------------------------------------------------------------------------- */
void gdb_stats_block(const unsigned counters[GDB_STATS_COUNTERS],
                     unsigned char block[GDB_STATS_BLOCK_BYTES])
{
  memset(block, 0, GDB_STATS_BLOCK_BYTES);
  for (int i = 0; i < GDB_STATS_COUNTERS; i++) put_u32(block + 4 * i, counters[i]);
}

unsigned gdb_stats_restore(unsigned snapshot, unsigned after)
{
  unsigned long long sum = (unsigned long long)snapshot + after;
  return sum > 0xFFFFFFFFULL ? 0xFFFFFFFFu : (unsigned)sum;
}
