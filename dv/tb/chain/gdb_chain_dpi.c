/* -----------------------------------------------------------------------------
 * gdb_chain_dpi.c : chain model and scoreboards of the chain testbench
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"
#include "gdb_model_cov.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_TILES 3
#define NE 16
#define NBEAT 1152
#define NSLOT 2304
#define STEPS_PER_FRAME 256
#define FRAME_LEN 32768
#define RING 64
#define MAX_SHOWN 16
#define COV_BURSTS 16
#define MAX_CUTS 2
/* feeder steps up to a tail cut that may be left incomplete */
#define FEED_LOOSE 3

/* beat [10:8], bank, swap, swap bank, degraded and cal of a tag's upper word */
#define TAG_HI_MASK 0xFFu

typedef unsigned long long u64;

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Expected step, one record per step in a ring
 * ------------------------------------------------------------------------- */
typedef struct {
  long long m;
  unsigned frame;
  int step;
  int out[MAX_TILES][NBEAT * 4];
  int tags[MAX_TILES][NBEAT * 2];
  int feed[2048];
  int seen[MAX_TILES + 1];
  int next[MAX_TILES + 1];
  int due[MAX_TILES + 1]; /* beats or samples expected on each output */
  int loose[MAX_TILES + 1]; /* output checked beat by beat, but not for its count */
} rec_t;

/* Tile disabled or reset in step step after sent beats of it have left (-1:
 * an unknown number), back from step rejoin, the first step of a later
 * frame */
typedef struct {
  int tile;
  long long step, rejoin;
  int sent;
} cut_t;

static struct {
  int ntiles;
  unsigned seed;
  int amp;
  void *tile[MAX_TILES];
  int last_bank[MAX_TILES];
  /* tables */
  unsigned *pfb[2];
  int pfb_len[2];
  unsigned wgt_buf[NSLOT * NE];
  /* acquisition */
  unsigned frame0;
  int running;
  long long lane_n[NE];
  long long steps_done;
  rec_t *rec;
  /* scoreboard */
  long long errors;
  long long kind_errors[4];
  int kind_shown[4];
  long long beats[MAX_TILES];
  long long steps_seen[MAX_TILES + 1];
  long long feed_samples;
  long long swaps[MAX_TILES];
  long long announced_steps;
  long long steps_due[MAX_TILES + 1];
  /* cuts of tiles' cascade outputs by a disable or a reset */
  cut_t cuts[MAX_CUTS];
  int ncuts;
  /* element slots of the covariance test: the tile and lane that own each */
  int cov_owner[NSLOT];
  int cov_lane[NSLOT];
  void *cov[MAX_TILES];
  unsigned char cov_block[MAX_TILES][GDB_COV_BLOCK_MAX_BYTES];
  unsigned cov_burst_addr[MAX_TILES][COV_BURSTS];
  unsigned cov_burst_beats[MAX_TILES][COV_BURSTS];
} ch;

/* ----------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
static u64 mix64(u64 x)
{
  x += 0x9E3779B97F4A7C15ULL;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  return x ^ (x >> 31);
}

static u64 hash3(u64 a, u64 b, u64 c)
{
  return mix64(a * 0x100000001B3ULL ^ mix64(b * 0x9E37ULL ^ mix64(c)));
}

static int sext(unsigned v, int w)
{
  unsigned m = 1u << (w - 1);
  v &= (1u << w) - 1;
  return (int)((v ^ m) - m);
}

/* errors by kind: 0 data, 1 tag, 2 feeder, 3 other; the first few of each
 * kind are printed */
enum { ERR_DATA = 0, ERR_TAG = 1, ERR_FEED = 2, ERR_OTHER = 3 };
static const char *const kind_name[4] = {"beat data", "beat tag", "feeder", "other"};

static void error_kind(int kind, const char *fmt, ...)
{
  ch.errors++;
  ch.kind_errors[kind]++;
  if (ch.kind_shown[kind] < MAX_SHOWN) {
    va_list ap;
    ch.kind_shown[kind]++;
    printf("ERROR: ");
    va_start(ap, fmt);
    vprintf(fmt, ap);
    va_end(ap);
    printf("\n");
  }
}

#define error_msg(...) error_kind(ERR_OTHER, __VA_ARGS__)

/* one line per kind of error seen */
void ch_error_summary(void)
{
  for (int k = 0; k < 4; k++)
    if (ch.kind_errors[k])
      printf("errors of kind %s: %lld\n", kind_name[k], ch.kind_errors[k]);
}

/* checks of the testbench itself and of the bound assertions */
void tb_error(void) { ch.errors++; }
long long ch_errors(void) { return ch.errors; }

/* ----------------------------------------------------------------------------
 * Element samples: the same sixteen streams reach every tile
 * ------------------------------------------------------------------------- */
static void elem_iq(int e, long long n, int *i, int *q)
{
  u64 h = hash3(ch.seed, (u64)e, (u64)n);
  int span = 2 * ch.amp + 1;
  *i = (int)(h % (u64)span) - ch.amp;
  *q = (int)((h >> 24) % (u64)span) - ch.amp;
}

/* TDATA of lane l at sample n of the acquisition, junk in the ignored bits */
int ch_elem_tdata(int lane, long long n)
{
  int i, q;
  elem_iq(lane, n, &i, &q);
  u64 h = hash3(ch.seed ^ 0x55, (u64)lane, (u64)n);
  unsigned junk = ((unsigned)(h & 3) << 14) | ((unsigned)((h >> 2) & 3) << 30);
  return (int)(((unsigned)i & 0x3FFFu) | (((unsigned)q & 0x3FFFu) << 16) | junk);
}

/* The same for the shared lane driver */
int tb_elem_tdata(int lane, long long n)
{
  return ch_elem_tdata(lane, n);
}

/* ----------------------------------------------------------------------------
 * Setup and tables
 * ------------------------------------------------------------------------- */
void ch_init(int ntiles, int seed, int amp)
{
  ch.ntiles = ntiles < 1 ? 1 : (ntiles > MAX_TILES ? MAX_TILES : ntiles);
  ch.seed = (unsigned)seed;
  ch.amp = amp;
  for (int t = 0; t < ch.ntiles; t++) {
    if (!ch.tile[t]) ch.tile[t] = gdb_tile_new();
    gdb_tile_reset(ch.tile[t]);
    ch.swaps[t] = 0;
  }
  if (!ch.rec) ch.rec = (rec_t *)calloc(RING, sizeof(rec_t));
  for (int r = 0; r < RING; r++) ch.rec[r].m = -1;
  ch.running = 0;
  ch.ncuts = 0;
  for (int s = 0; s < NSLOT; s++) ch.cov_owner[s] = -1;
  for (int t = 0; t < ch.ntiles; t++) {
    gdb_cov_free(ch.cov[t]);
    ch.cov[t] = gdb_cov_new();
  }
}

/* Tile t is disabled or reset in step cut_step after sent beats of it have
 * left, and acquires again at step rejoin_step, the first step of a later
 * frame. Its downstream tile sees a short step and then silent steps. A sent
 * count of -1 leaves the count of the cut step open, for the tail, whose own
 * output is not paired downstream. */
void ch_cut(int tile, long long cut_step, int sent, long long rejoin_step)
{
  if (ch.ncuts >= MAX_CUTS) {
    error_msg("more than %d cuts declared", MAX_CUTS);
    return;
  }
  cut_t *c = &ch.cuts[ch.ncuts++];
  c->tile = tile;
  c->step = cut_step;
  c->rejoin = rejoin_step;
  c->sent = sent;
}

/* cut of tile t that holds step m, from its cut step up to its rejoin */
static const cut_t *cut_of(int t, long long m)
{
  for (int c = 0; c < ch.ncuts; c++)
    if (ch.cuts[c].tile == t && m >= ch.cuts[c].step && m < ch.cuts[c].rejoin)
      return &ch.cuts[c];
  return NULL;
}

static int rejoins_at(int t, long long m)
{
  for (int c = 0; c < ch.ncuts; c++)
    if (ch.cuts[c].tile == t && ch.cuts[c].rejoin == m) return 1;
  return 0;
}

static int read_coefs(const char *path, unsigned *out, int need)
{
  FILE *f = fopen(path, "r");
  if (!f) {
    error_msg("cannot open %s", path);
    return 0;
  }
  char line[256];
  int n = 0;
  while (n < need && fgets(line, sizeof(line), f)) {
    char *p = line;
    while (*p == ' ' || *p == '\t') p++;
    if (*p == '#' || *p == '\n' || *p == '\r' || *p == 0) continue;
    out[n++] = (unsigned)strtol(p, NULL, 0) & 0x3FFFFu;
  }
  fclose(f);
  if (n != need) error_msg("%s holds %d coefficients, %d needed", path, n, need);
  return n;
}

int ch_load_pfb(const char *user_path, const char *feed_path)
{
  int ok = 1;
  for (int s = 0; s < 2; s++) {
    int need = s ? 24576 : 3072;
    free(ch.pfb[s]);
    ch.pfb[s] = (unsigned *)calloc(need, sizeof(unsigned));
    ch.pfb_len[s] = need;
    if (read_coefs(s ? feed_path : user_path, ch.pfb[s], need) != need) ok = 0;
  }
  return ok;
}

int ch_pfb_len(int side) { return ch.pfb_len[side & 1]; }
int ch_pfb_word(int side, int idx) { return (int)ch.pfb[side & 1][idx]; }

/* weight word idx = slot * 16 + element of table generation gen of a tile.
 * An element slot of the covariance test holds 0x8000 (-1.0) on its own lane
 * of its own tile and zero everywhere else. */
int ch_wgt_word(int tile, int gen, int idx)
{
  int slot = idx / NE;
  if (slot >= 0 && slot < NSLOT && ch.cov_owner[slot] >= 0)
    return (tile == ch.cov_owner[slot] && idx % NE == ch.cov_lane[slot]) ? 0x8000 : 0;
  return (int)hash3(ch.seed ^ 0xA5A5ULL, (u64)(tile * 4096 + gen), (u64)idx);
}

/* slot carries lane `lane` of tile `tile` alone */
void ch_cov_slot(int slot, int tile, int lane)
{
  if (slot < 0 || slot >= NSLOT) return;
  ch.cov_owner[slot] = tile;
  ch.cov_lane[slot] = lane;
}

int ch_cov_owner(int slot) { return (slot >= 0 && slot < NSLOT) ? ch.cov_owner[slot] : -1; }
int ch_cov_lane(int slot) { return (slot >= 0 && slot < NSLOT) ? ch.cov_lane[slot] : -1; }

/* ----------------------------------------------------------------------------
 * Commands on the tile models, whose commit scheduler judges every commit
 * ------------------------------------------------------------------------- */
void ch_reg(int tile, int offset, int value)
{
  gdb_tile_write_reg(ch.tile[tile], offset, (unsigned)value);
}

/* Descriptor on a tile model; gen names the weight table of a wload.
 * Returns the status code with the detail field in [31:16]. */
int ch_cmd(int tile, int w0, int w1, int w2, int w3, int w4, int w5, int w6,
           int gen, int enabled)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  const unsigned *tw = NULL;
  int tl = 0;
  unsigned op = d[0] & 0xFF;
  if (op == 2) {
    tw = ch.pfb[d[1] & 1];
    tl = ch.pfb_len[d[1] & 1];
  } else if (op == 3) {
    int first = (int)(d[2] & 0xFFF);
    for (int s = first; s < NSLOT; s++)
      for (int e = 0; e < NE; e++)
        ch.wgt_buf[tl++] = (unsigned)ch_wgt_word(tile, gen, s * NE + e);
    tw = ch.wgt_buf;
  }
  int st = gdb_tile_cmd(ch.tile[tile], d, tw, tl, enabled);
  return st | (gdb_tile_cmd_detail(ch.tile[tile]) << 16);
}

/* absolute step index of (frame, step) from the acquisition start */
static long long abs_step(unsigned frame, int step)
{
  return (long long)(int)(frame - ch.frame0) * STEPS_PER_FRAME + step;
}

/* Commit while enabled. started is the step whose beamformer start has
 * passed last on this tile when the command executes, -1 before the first. */
int ch_commit(int tile, int bank, int frame, long long started)
{
  unsigned d[8] = {5, (unsigned)bank & 1u, (unsigned)frame, 0, 0, 0, 0, 0};
  unsigned pos_frame = ch.frame0 + (unsigned)(started < 0 ? 0 : started / STEPS_PER_FRAME);
  int pos_step = (int)(started < 0 ? 0 : started % STEPS_PER_FRAME);
  return gdb_tile_cmd_at(ch.tile[tile], d, NULL, 0, 1, started >= 0, pos_frame, pos_step);
}

/* the step whose start makes a commit for frame late on a tile */
long long ch_late_step(int tile, int frame)
{
  return tile == 0 ? abs_step((unsigned)frame - 1u, 252) : abs_step((unsigned)frame, 0);
}

/* ENABLED clears on every tile */
void ch_disable(void)
{
  for (int t = 0; t < ch.ntiles; t++) {
    gdb_tile_disable(ch.tile[t]);
    gdb_cov_disable(ch.cov[t]);
  }
  ch.running = 0;
}

/* ENABLED clears on one tile */
void ch_tile_disable(int tile)
{
  gdb_tile_disable(ch.tile[tile]);
  gdb_cov_disable(ch.cov[tile]);
}

/* One tile reset alone. Declare its silent steps with ch_cut, so that no
 * step runs on it until it acquires again. */
void ch_tile_reset(int tile) { gdb_tile_reset(ch.tile[tile]); }

int ch_commit_status(int tile) { return (int)gdb_tile_commit_status(ch.tile[tile]); }
int ch_commit_frame(int tile) { return (int)gdb_tile_commit_frame(ch.tile[tile]); }
int ch_commit_irq(int tile) { return (int)gdb_tile_irq(ch.tile[tile]); }
int ch_cal_status(int tile) { return (int)gdb_tile_cal_status(ch.tile[tile]); }
int ch_active_bank(int tile) { return gdb_tile_active_bank(ch.tile[tile]); }
int ch_bank_valid(int tile) { return gdb_tile_bank_valid(ch.tile[tile]); }
int ch_chain(int tile) { return gdb_tile_chain(ch.tile[tile]); }
long long ch_swaps(int tile) { return ch.swaps[tile]; }
long long ch_announced_steps(void) { return ch.announced_steps; }

long long ch_counter(int tile, int idx)
{
  return (long long)gdb_tile_counter(ch.tile[tile], idx);
}

/* ----------------------------------------------------------------------------
 * Acquisition and steps
 * ------------------------------------------------------------------------- */
static void check_rec_complete(const rec_t *r)
{
  if (r->m < 0) return;
  for (int k = 0; k < ch.ntiles; k++)
    if (!r->loose[k] && r->seen[k] != r->due[k])
      error_msg("step %lld (frame %u step %d): %d of %d beats seen from tile %d", r->m,
                r->frame, r->step, r->seen[k], r->due[k], k);
  if (!r->loose[ch.ntiles] && r->seen[ch.ntiles] != r->due[ch.ntiles])
    error_msg("step %lld (frame %u step %d): %d of %d feeder samples seen", r->m,
              r->frame, r->step, r->seen[ch.ntiles], r->due[ch.ntiles]);
}

void ch_acq_start(int frame0)
{
  ch.frame0 = (unsigned)frame0;
  ch.steps_done = 0;
  ch.running = 1;
  for (int l = 0; l < NE; l++) ch.lane_n[l] = 0;
  for (int t = 0; t < ch.ntiles; t++) {
    gdb_tile_start(ch.tile[t], ch.frame0);
    ch.last_bank[t] = gdb_tile_active_bank(ch.tile[t]);
  }
  for (int r = 0; r < RING; r++) ch.rec[r].m = -1;
}

/* Beats of one step leaving tile t's adder, with the map fields of the bank
 * each carries, into the tile's covariance model */
static void cov_step(int t, const int *out, const int *tags)
{
  int state = gdb_cov_state(ch.cov[t]);
  if (state != GDB_COV_ARMED && state != GDB_COV_OPEN) return;
  for (int b = 0; b < NBEAT; b++) {
    unsigned lo = (unsigned)tags[2 * b];
    unsigned hi = (unsigned)tags[2 * b + 1] & TAG_HI_MASK;
    int bank = (int)((hi >> GDB_TAG_HI_BANK) & 1u);
    unsigned long long map[2] = {0, 0};
    for (int p = 0; p < 2; p++)
      if (gdb_tile_map_word(ch.tile[t], bank, 2 * b + p, &map[p]) == 2) map[p] = 0;
    gdb_cov_beat(ch.cov[t], lo, hi, map[0], map[1], out[4 * b], out[4 * b + 1], out[4 * b + 2],
                 out[4 * b + 3]);
  }
}

static void run_step(long long m)
{
  static int raw[NE * 128 * 2];
  static int up[NBEAT * 4];
  static int up_tags[NBEAT * 2];
  rec_t *r = &ch.rec[m % RING];
  check_rec_complete(r);
  for (int e = 0; e < NE; e++)
    for (int s = 0; s < 128; s++) {
      int i, q;
      elem_iq(e, 128 * m + s, &i, &q);
      raw[(e * 128 + s) * 2] = i;
      raw[(e * 128 + s) * 2 + 1] = q;
    }
  memset(r, 0, sizeof(*r));
  r->m = m;
  r->frame = ch.frame0 + (unsigned)(m / STEPS_PER_FRAME);
  r->step = (int)(m % STEPS_PER_FRAME);
  for (int t = 0; t < ch.ntiles; t++) {
    void *tm = ch.tile[t];
    const cut_t *own = cut_of(t, m);
    const cut_t *upper = t > 0 ? cut_of(t - 1, m) : NULL;
    r->due[t] = NBEAT;
    if (own && m > own->step) {
      /* out: no output, and the upstream of the next tile is silent */
      if (m == own->step + 1) gdb_tile_disable(tm);
      r->due[t] = 0;
      memset(up, 0, sizeof(up));
      memset(up_tags, 0, sizeof(up_tags));
      continue;
    }
    if (rejoins_at(t, m)) gdb_tile_start(tm, r->frame);
    if (own && own->sent < 0) r->loose[t] = 1;
    else if (own) r->due[t] = own->sent;
    if (upper) gdb_tile_up_short(tm, m == upper->step ? upper->sent : 0);
    gdb_tile_step(tm, raw);
    if (gdb_tile_frame(tm) != r->frame || gdb_tile_step_num(tm) != r->step)
      error_msg("model of tile %d numbers step %lld as frame %u step %d", t, m,
                gdb_tile_frame(tm), gdb_tile_step_num(tm));
    int bank = gdb_tile_active_bank(tm);
    if (bank != ch.last_bank[t]) ch.swaps[t]++;
    ch.last_bank[t] = bank;
    gdb_tile_cascade_tags(tm, t > 0 ? up : NULL, t > 0 ? up_tags : NULL, r->out[t],
                          r->tags[t]);
    cov_step(t, r->out[t], r->tags[t]);
    memcpy(up, r->out[t], sizeof(up));
    memcpy(up_tags, r->tags[t], sizeof(up_tags));
    if (t == 0 && (r->tags[0][1] & 0x10)) ch.announced_steps++;
  }
  void *tail = ch.tile[ch.ntiles - 1];
  const cut_t *tail_cut = cut_of(ch.ntiles - 1, m);
  if (tail_cut && m > tail_cut->step) {
    r->due[ch.ntiles] = 0;
  } else {
    gdb_tile_feeder(tail, r->feed, NULL);
    r->due[ch.ntiles] = 1024;
  }
  /* the feeder steps in flight when the tail is cut */
  for (int d = 0; d <= FEED_LOOSE; d++) {
    const cut_t *c = cut_of(ch.ntiles - 1, m + d);
    if (c && c->step == m + d) r->loose[ch.ntiles] = 1;
  }
  for (int k = 0; k <= ch.ntiles; k++)
    if (r->due[k] > 0 && !r->loose[k]) ch.steps_due[k]++;
}

/* Sample n of a lane accepted by every tile; returns the step it completes
 * or -1 */
long long ch_accept(int lane, int tdata, int tuser)
{
  if (!ch.running || lane < 0 || lane >= NE) return -1;
  long long n = ch.lane_n[lane];
  if (n == 0 && !tuser) return -1;
  if (tdata != ch_elem_tdata(lane, n))
    error_msg("lane %d sample %lld: tdata %08x driven, %08x expected", lane, n,
              (unsigned)tdata, (unsigned)ch_elem_tdata(lane, n));
  if (tuser && (n % FRAME_LEN) != 0) error_msg("lane %d strobe at sample %lld", lane, n);
  ch.lane_n[lane] = n + 1;
  long long need = 128 * (ch.steps_done + 1);
  for (int l = 0; l < NE; l++)
    if (ch.lane_n[l] < need) return -1;
  long long m = ch.steps_done;
  run_step(m);
  ch.steps_done++;
  return m;
}

long long ch_steps_done(void) { return ch.steps_done; }
int ch_frame0(void) { return (int)ch.frame0; }

/* ----------------------------------------------------------------------------
 * Scoreboards
 * ------------------------------------------------------------------------- */
static rec_t *find_rec(unsigned frame, int step, unsigned mask)
{
  rec_t *best = NULL;
  for (int r = 0; r < RING; r++) {
    rec_t *x = &ch.rec[r];
    if (x->m < 0) continue;
    if (((x->frame ^ frame) & mask) == 0 && x->step == step)
      if (!best || x->m > best->m) best = x;
  }
  return best;
}

/* Beat leaving tile k: its cascade output, or on the tail the beat sent to
 * the switch. Returns the number of new errors. */
int ch_check_beat(int k, int i0, int q0, int i1, int q1, int tag_lo, int tag_hi, int last)
{
  long long before = ch.errors;
  unsigned frame = (unsigned)tag_lo & 0xFFFF;
  int step = (int)(((unsigned)tag_lo >> 16) & 0xFF);
  int beat = (int)((((unsigned)tag_lo >> 24) & 0xFF) | (((unsigned)tag_hi & 7) << 8));
  rec_t *r = find_rec(frame, step, 0xFFFF);
  ch.beats[k]++;
  if (!r) {
    error_msg("tile %d: beat of frame %u step %d beat %d matches no modelled step", k, frame,
              step, beat);
    return (int)(ch.errors - before);
  }
  if (beat != r->next[k])
    error_msg("tile %d step %lld: beat %d where %d was due", k, r->m, beat, r->next[k]);
  int b = beat < NBEAT ? beat : NBEAT - 1;
  const int *e = &r->out[k][b * 4];
  int got[4] = {sext((unsigned)i0, 24), sext((unsigned)q0, 24), sext((unsigned)i1, 24),
                sext((unsigned)q1, 24)};
  if (got[0] != e[0] || got[1] != e[1] || got[2] != e[2] || got[3] != e[3])
    error_kind(ERR_DATA, "tile %d step %lld (frame %u step %d) beat %d: data (%d,%d,%d,%d) expected "
              "(%d,%d,%d,%d)",
              k, r->m, r->frame, r->step, beat, got[0], got[1], got[2], got[3], e[0], e[1],
              e[2], e[3]);
  unsigned ehi = (unsigned)r->tags[k][b * 2 + 1] & TAG_HI_MASK;
  unsigned elo = (unsigned)r->tags[k][b * 2];
  if ((unsigned)tag_lo != elo || ((unsigned)tag_hi & TAG_HI_MASK) != ehi)
    error_kind(ERR_TAG, "tile %d step %lld (frame %u step %d) beat %d: tag %02x_%08x expected "
              "%02x_%08x (bank [3], swap [4], swap_bank [5], degraded [6], cal [7] of the "
              "high part)",
              k, r->m, r->frame, r->step, beat, (unsigned)tag_hi & TAG_HI_MASK, (unsigned)tag_lo,
              ehi, elo);
  if (last != (beat == NBEAT - 1))
    error_msg("tile %d step %lld beat %d: TLAST %d", k, r->m, beat, last);
  if (r->seen[k] >= r->due[k])
    error_msg("tile %d step %lld beat %d: beyond the %d beats due", k, r->m, beat, r->due[k]);
  r->next[k] = beat + 1;
  r->seen[k]++;
  if (r->seen[k] == r->due[k] && !r->loose[k]) ch.steps_seen[k]++;
  return (int)(ch.errors - before);
}

/* Feeder sample of the tail */
int ch_check_feed(int tdata, int tuser, int last)
{
  long long before = ch.errors;
  int step = (int)((unsigned)tuser & 0xFF);
  unsigned frame = ((unsigned)tuser >> 8) & 0xFF;
  int k = ch.ntiles;
  rec_t *r = find_rec(frame, step, 0xFF);
  ch.feed_samples++;
  if (!r) {
    error_msg("feeder sample of frame %u step %d matches no modelled step", frame, step);
    return (int)(ch.errors - before);
  }
  int n = r->next[k];
  int gi = sext((unsigned)tdata & 0xFFFF, 16), gq = sext((unsigned)tdata >> 16, 16);
  if (n >= 1024) error_msg("feeder step %lld: sample %d past the end of the step", r->m, n);
  else if (gi != r->feed[2 * n] || gq != r->feed[2 * n + 1])
    error_kind(ERR_FEED, "feeder step %lld (frame %u step %d) sample %d: (%d,%d) expected (%d,%d)", r->m,
              r->frame, r->step, n, gi, gq, r->feed[2 * n], r->feed[2 * n + 1]);
  if (last != (n == 1023)) error_msg("feeder step %lld sample %d: TLAST %d", r->m, n, last);
  if (r->seen[k] >= r->due[k])
    error_msg("feeder step %lld sample %d: beyond the %d samples due", r->m, n, r->due[k]);
  r->next[k] = n + 1;
  r->seen[k]++;
  if (r->seen[k] == r->due[k] && !r->loose[k]) ch.steps_seen[k]++;
  return (int)(ch.errors - before);
}

/* steps fully seen on output k (tiles 0..n-1, then the feeder) */
long long ch_steps_seen(int k) { return ch.steps_seen[k]; }
long long ch_steps_due(int k) { return ch.steps_due[k]; }
long long ch_beats(int k) { return ch.beats[k]; }
long long ch_feed_samples(void) { return ch.feed_samples; }

/* every step still in the ring must be complete on every output */
void ch_final_check(void)
{
  for (int r = 0; r < RING; r++) {
    check_rec_complete(&ch.rec[r]);
    ch.rec[r].m = -1;
  }
}

/* ----------------------------------------------------------------------------
 * Covariance windows of the tiles
 * ------------------------------------------------------------------------- */
int ch_cov_check(int w0, int w1, int w2, int w3, int w4, int w5, int w6, int busy)
{
  unsigned d[8] = {(unsigned)w0, (unsigned)w1, (unsigned)w2, (unsigned)w3,
                   (unsigned)w4, (unsigned)w5, (unsigned)w6, 0};
  return gdb_cov_check(d, busy, NSLOT);
}

void ch_cov_arm(int tile, int first_slot, int slots, int frames)
{
  gdb_cov_arm(ch.cov[tile], first_slot, slots, frames);
}

int ch_cov_state(int tile) { return gdb_cov_state(ch.cov[tile]); }
int ch_cov_status(int tile) { return gdb_cov_status(ch.cov[tile]); }
int ch_cov_samples(int tile) { return (int)gdb_cov_samples(ch.cov[tile]); }

/* Length of the expected block of a tile, 0 while its window runs */
int ch_cov_block_len(int tile) { return gdb_cov_block(ch.cov[tile], ch.cov_block[tile]); }

/* Byte of the block taken by the last ch_cov_block_len */
int ch_cov_byte(int tile, int idx)
{
  return (idx >= 0 && idx < GDB_COV_BLOCK_MAX_BYTES) ? ch.cov_block[tile][idx] : -1;
}

int ch_cov_bursts(int tile, int addr)
{
  return gdb_cov_bursts(ch.cov[tile], (unsigned)addr, ch.cov_burst_addr[tile],
                        ch.cov_burst_beats[tile], COV_BURSTS);
}

int ch_cov_burst_addr(int tile, int n)
{
  return (n >= 0 && n < COV_BURSTS) ? (int)ch.cov_burst_addr[tile][n] : -1;
}

int ch_cov_burst_beats(int tile, int n)
{
  return (n >= 0 && n < COV_BURSTS) ? (int)ch.cov_burst_beats[tile][n] : -1;
}

#ifdef __cplusplus
}
#endif
