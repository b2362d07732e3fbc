/* -----------------------------------------------------------------------------
 * gdb_tb_dpi_mon.c : monitor and stats model glue of the top testbench
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"
#include "gdb_model_mon.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NE GDB_NE
#define NBEAT GDB_NBEAT
#define NSLOT GDB_NSLOT
#define UM GDB_USER_M
#define LANE_BUF 8192

#ifdef __cplusplus
extern "C" {
#endif

/* Tables and upstream beats of the main testbench glue */
extern int tb_tbl_len(int id);
extern int tb_tbl_word(int id, int idx);
extern int tb_up_ready(long long m);
extern void tb_up_beat(long long m, int beat, int *i0, int *q0, int *i1, int *q1,
                       int *tag_lo, int *tag_hi);
extern void tb_error(void);

/* The covariance glue takes the same beats */
extern void tbc_beat(unsigned tag_lo, unsigned tag_hi, unsigned long long map0,
                     unsigned long long map1, int i0, int q0, int i1, int q1);

/* ----------------------------------------------------------------------------
 * State: a tile model of the chip of its own, so the cascade output beats of
 * every step are at hand with their tags and map fields
 * ------------------------------------------------------------------------- */
static struct {
  void *tile;
  void *mon;
  int position;
  unsigned lane_mask;
  int armed[NE];
  long long lane_n[NE];
  int lane_iq[NE][LANE_BUF][2];
  long long steps_done;
  long long pending;          /* step whose cascade waits for upstream, or -1 */
  long long up_degraded_from; /* upstream steps forced degraded */
  long long up_degraded_to;
  int up[NBEAT * 4];
  int up_tags[NBEAT * 2];
  int out[NBEAT * 4];
  int tags[NBEAT * 2];
  unsigned char block[GDB_MON_BLOCK_BYTES];
} tm;

static void fail_msg(const char *what, long long m)
{
  printf("ERROR: mon model: %s (step %lld)\n", what, m);
  tb_error();
}

/* ----------------------------------------------------------------------------
 * Setup and mirrors
 * ------------------------------------------------------------------------- */
void tbm_init(int position)
{
  if (!tm.tile) tm.tile = gdb_tile_new();
  gdb_tile_reset(tm.tile);
  gdb_mon_free(tm.mon);
  tm.mon = gdb_mon_new();
  tm.position = position;
  tm.steps_done = 0;
  tm.pending = -1;
  tm.up_degraded_from = -1;
  tm.up_degraded_to = -1;
}

void tbm_reg(int offset, int value) { gdb_tile_write_reg(tm.tile, offset, (unsigned)value); }

/* Same command on the mirror tile, table words taken from the main glue */
int tbm_cmd(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int tbl_id,
            int tbl_avail, int enabled)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  unsigned *words = NULL;
  int len = 0;
  if (tbl_id >= 0) {
    int first = ((unsigned)w0 & 0xFF) == 3 ? (w2 & 0xFFF) : 0;
    int total = tb_tbl_len(tbl_id);
    int start = ((unsigned)w0 & 0xFF) == 3 ? first * GDB_WLOAD_WORDS : 0;
    len = total - start;
    if (len < 0) len = 0;
    if (tbl_avail >= 0 && tbl_avail < len) len = tbl_avail;
    words = (unsigned *)malloc(sizeof(unsigned) * (size_t)(len > 0 ? len : 1));
    for (int i = 0; i < len; i++) words[i] = (unsigned)tb_tbl_word(tbl_id, start + i);
  }
  int st = gdb_tile_cmd(tm.tile, d, words, len, enabled);
  free(words);
  return st | (gdb_tile_cmd_detail(tm.tile) << 16);
}

/* ----------------------------------------------------------------------------
 * Acquisition
 * ------------------------------------------------------------------------- */
void tbm_start(int frame0, int lane_mask)
{
  tm.lane_mask = (unsigned)lane_mask & ((1u << NE) - 1u);
  tm.steps_done = 0;
  tm.pending = -1;
  for (int l = 0; l < NE; l++) {
    tm.armed[l] = 0;
    tm.lane_n[l] = 0;
  }
  gdb_tile_start(tm.tile, (unsigned)frame0);
}

/* Upstream steps from..to (acquisition step index) arrive with the degraded
 * flag forced on by the testbench */
void tbm_up_degraded(long long from, long long to)
{
  tm.up_degraded_from = from;
  tm.up_degraded_to = to;
}

/* Map data of a slot as the beat carries it; an uncorrectable word counts as
 * an inactive slot */
static unsigned long long beat_map(int bank, int slot)
{
  unsigned long long word = 0;
  if (gdb_tile_map_word(tm.tile, bank, slot, &word) == 2) return 0;
  return word;
}

static void finish_step(long long m, const int *up)
{
  if (up && m >= tm.up_degraded_from && m <= tm.up_degraded_to) {
    for (int b = 0; b < NBEAT; b++) tm.up_tags[2 * b + 1] |= 1 << (GDB_TAG_HI_BANK + 3);
  }
  gdb_tile_cascade_tags(tm.tile, up, up ? tm.up_tags : NULL, tm.out, tm.tags);
  for (int b = 0; b < NBEAT; b++) {
    unsigned lo = (unsigned)tm.tags[2 * b];
    unsigned hi = (unsigned)tm.tags[2 * b + 1] & GDB_TAG_HI_MASK;
    int bank = (int)((hi >> GDB_TAG_HI_BANK) & 1);
    unsigned long long map0 = beat_map(bank, 2 * b);
    unsigned long long map1 = beat_map(bank, 2 * b + 1);
    gdb_mon_beat(tm.mon, lo, hi, map0, map1, tm.out[4 * b], tm.out[4 * b + 1],
                 tm.out[4 * b + 2], tm.out[4 * b + 3]);
    tbc_beat(lo, hi, map0, map1, tm.out[4 * b], tm.out[4 * b + 1], tm.out[4 * b + 2],
             tm.out[4 * b + 3]);
  }
}

/* Resolves a step waiting for its upstream beats; called every cycle */
void tbm_tick(void)
{
  long long m = tm.pending;
  if (m < 0 || !tb_up_ready(m)) return;
  for (int b = 0; b < NBEAT; b++) {
    int *u = &tm.up[4 * b];
    tb_up_beat(m, b, &u[0], &u[1], &u[2], &u[3], &tm.up_tags[2 * b], &tm.up_tags[2 * b + 1]);
  }
  finish_step(m, tm.up);
  tm.pending = -1;
}

static void run_step(long long m)
{
  static int raw[NE * UM * 2];
  for (int e = 0; e < NE; e++)
    for (int s = 0; s < UM; s++) {
      long long n = UM * m + s;
      int on = (int)((tm.lane_mask >> e) & 1);
      raw[(e * UM + s) * 2] = on ? tm.lane_iq[e][n % LANE_BUF][0] : 0;
      raw[(e * UM + s) * 2 + 1] = on ? tm.lane_iq[e][n % LANE_BUF][1] : 0;
    }
  if (tm.pending >= 0) fail_msg("upstream beats of the previous step never came", tm.pending);
  gdb_tile_step(tm.tile, raw);
  if (tm.position == 0) {
    finish_step(m, NULL);
  } else {
    tm.pending = m;
    tbm_tick();
  }
}

/* Sample accepted on lane l, as the main glue sees it */
void tbm_accept(int lane, int tdata, int tuser)
{
  if (lane < 0 || lane >= NE) return;
  if (!tm.armed[lane]) {
    if (!tuser) return;
    tm.armed[lane] = 1;
    tm.lane_n[lane] = 0;
  }
  long long n = tm.lane_n[lane]++;
  tm.lane_iq[lane][n % LANE_BUF][0] = tdata & 0x3FFF;
  tm.lane_iq[lane][n % LANE_BUF][1] = (tdata >> 16) & 0x3FFF;
  long long need = UM * (tm.steps_done + 1);
  if (tm.lane_mask == 0) return;
  for (int l = 0; l < NE; l++)
    if (((tm.lane_mask >> l) & 1) && (!tm.armed[l] || tm.lane_n[l] < need)) return;
  run_step(tm.steps_done);
  tm.steps_done++;
}

/* ----------------------------------------------------------------------------
 * mon and stats
 * ------------------------------------------------------------------------- */
int tbm_mon_check(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int busy)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  return gdb_mon_check(d, busy);
}

int tbm_stats_check(int w0, int w1, int w2, int w3, int w4, int w5, int w6)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  return gdb_stats_check(d);
}

void tbm_mon_arm(int first_slot, int sub, int frames)
{
  gdb_mon_arm(tm.mon, first_slot, sub, frames);
}

/* ENABLED clears: the window ends and the tile drops its scheduler state */
void tbm_disable(void)
{
  gdb_mon_disable(tm.mon);
  gdb_tile_disable(tm.tile);
}

int tbm_mon_state(void) { return gdb_mon_state(tm.mon); }

/* Byte of the expected result block, -1 while the window runs */
int tbm_mon_byte(int idx)
{
  if (!gdb_mon_block(tm.mon, tm.block)) return -1;
  return (idx >= 0 && idx < GDB_MON_BLOCK_BYTES) ? tm.block[idx] : -1;
}

double tbm_mon_acc(int part) { return gdb_mon_acc(tm.mon, part); }
int tbm_mon_samples(void) { return (int)gdb_mon_samples(tm.mon); }
int tbm_mon_status(void) { return gdb_mon_status(tm.mon); }

/* Expected stats block: counters set one by one, words read back */
static unsigned stats_counters[GDB_STATS_COUNTERS];
static unsigned char stats_block[GDB_STATS_BLOCK_BYTES];

void tbm_stats_set(int idx, int value)
{
  if (idx >= 0 && idx < GDB_STATS_COUNTERS) stats_counters[idx] = (unsigned)value;
}

int tbm_stats_word(int idx)
{
  gdb_stats_block(stats_counters, stats_block);
  if (idx < 0 || idx >= GDB_STATS_BLOCK_BYTES / 4) return 0;
  unsigned w = 0;
  for (int b = 0; b < 4; b++) w |= (unsigned)stats_block[4 * idx + b] << (8 * b);
  return (int)w;
}

/* Counter after a stats with clear whose block write failed */
int tbm_stats_restore(int snapshot, int after)
{
  return (int)gdb_stats_restore((unsigned)snapshot, (unsigned)after);
}

#ifdef __cplusplus
}
#endif
