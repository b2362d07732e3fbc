/* -----------------------------------------------------------------------------
 * gdb_tb_dpi_cov.c : covariance model glue of the top testbench
 * -----------------------------------------------------------------------------
 */
#include "gdb_dims.h"
#include "gdb_model_cov.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_BURSTS 16

#ifdef __cplusplus
extern "C" {
#endif

extern void tb_error(void);

/* ----------------------------------------------------------------------------
 * State: the cov model takes the beats of the monitor glue's tile model. While
 * held, the beats wait in a queue until the testbench knows how far the chip
 * got before a disable.
 * ------------------------------------------------------------------------- */
typedef struct {
  unsigned lo, hi;
  unsigned long long map0, map1;
  int i0, q0, i1, q1;
} held_beat_t;

static struct {
  void *cov;
  int hold;
  held_beat_t *queue;
  long long queued, room;
  long long beats_seen;
  int bursts;
  unsigned burst_addr[MAX_BURSTS];
  unsigned burst_beats[MAX_BURSTS];
  unsigned char block[GDB_COV_BLOCK_MAX_BYTES];
} tc;

void tbc_init(void)
{
  gdb_cov_free(tc.cov);
  tc.cov = gdb_cov_new();
  tc.hold = 0;
  tc.queued = 0;
  tc.beats_seen = 0;
  tc.bursts = 0;
}

/* ----------------------------------------------------------------------------
 * Beats
 * ------------------------------------------------------------------------- */
static void feed(const held_beat_t *b)
{
  if (!tc.cov) return;
  gdb_cov_beat(tc.cov, b->lo, b->hi, b->map0, b->map1, b->i0, b->q0, b->i1, b->q1);
}

/* One beat leaving the adder of the monitor glue's tile model */
void tbc_beat(unsigned tag_lo, unsigned tag_hi, unsigned long long map0,
              unsigned long long map1, int i0, int q0, int i1, int q1)
{
  held_beat_t b = {tag_lo, tag_hi, map0, map1, i0, q0, i1, q1};
  tc.beats_seen++;
  if (!tc.hold) {
    feed(&b);
    return;
  }
  if (tc.queued == tc.room) {
    tc.room = tc.room ? 2 * tc.room : 4 * GDB_NBEAT;
    tc.queue = (held_beat_t *)realloc(tc.queue, sizeof(held_beat_t) * (size_t)tc.room);
  }
  tc.queue[tc.queued++] = b;
}

long long tbc_beats_seen(void) { return tc.beats_seen; }

void tbc_hold(int on) { tc.hold = on; }

/* Feeds the held beats up to and including beat `beat` of step `step` of
 * frame `frame`, and drops the rest. Returns the beats fed, or -1 when that
 * beat was never held. */
long long tbc_release(int frame, int step, int beat)
{
  long long fed = -1;
  for (long long n = 0; n < tc.queued; n++) {
    const held_beat_t *b = &tc.queue[n];
    unsigned f = b->lo & 0xFFFFu, s = (b->lo >> 16) & 0xFFu;
    unsigned n_beat = ((b->lo >> 24) & 0xFFu) | ((b->hi & ((1u << GDB_TAG_HI_BANK) - 1u)) << 8);
    feed(b);
    if (f == ((unsigned)frame & 0xFFFFu) && s == (unsigned)step && n_beat == (unsigned)beat) {
      fed = n + 1;
      break;
    }
  }
  if (fed < 0) {
    printf("ERROR: cov model: frame %d step %d beat %d was never held\n", frame, step, beat);
    tb_error();
  }
  tc.queued = 0;
  tc.hold = 0;
  return fed;
}

/* Feeds every held beat */
void tbc_flush(void)
{
  for (long long n = 0; n < tc.queued; n++) feed(&tc.queue[n]);
  tc.queued = 0;
  tc.hold = 0;
}

/* ----------------------------------------------------------------------------
 * Commands and results
 * ------------------------------------------------------------------------- */
int tbc_check(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int busy)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  return gdb_cov_check(d, busy, GDB_NSLOT);
}

void tbc_arm(int first_slot, int slots, int frames)
{
  gdb_cov_arm(tc.cov, first_slot, slots, frames);
}

void tbc_disable(void) { gdb_cov_disable(tc.cov); }

int tbc_state(void) { return gdb_cov_state(tc.cov); }
int tbc_status(void) { return gdb_cov_status(tc.cov); }
int tbc_samples(void) { return (int)gdb_cov_samples(tc.cov); }

/* Length of the expected block, 0 while the window runs */
int tbc_block_len(void) { return gdb_cov_block(tc.cov, tc.block); }

/* Byte of the block taken by the last tbc_block_len */
int tbc_byte(int idx)
{
  return (idx >= 0 && idx < GDB_COV_BLOCK_MAX_BYTES) ? tc.block[idx] : -1;
}

int tbc_bursts(int addr)
{
  tc.bursts = gdb_cov_bursts(tc.cov, (unsigned)addr, tc.burst_addr, tc.burst_beats, MAX_BURSTS);
  return tc.bursts;
}

int tbc_burst_addr(int n) { return n >= 0 && n < MAX_BURSTS ? (int)tc.burst_addr[n] : -1; }
int tbc_burst_beats(int n) { return n >= 0 && n < MAX_BURSTS ? (int)tc.burst_beats[n] : -1; }

long long tbc_re(int k) { return gdb_cov_re(tc.cov, k); }

#ifdef __cplusplus
}
#endif
