/* -----------------------------------------------------------------------------
 * gdb_tb_dpi.c : stimulus, chain model and scoreboards of the top testbench
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NE GDB_NE
#define NBEAT GDB_NBEAT
#define NSLOT GDB_NSLOT
#define UM GDB_USER_M
#define HOP GDB_FEED_HOP
#define WPS GDB_WLOAD_WORDS
#define FRAME_LEN (GDB_STEPS * UM)
#define RING 32
#define LANE_BUF 8192
#define MAX_ERRORS_SHOWN 12
#define REF_STEPS 1024

/* Upper word of a cascade tag as compared: beat bits above 8, bank, swap,
 * swap bank, degraded and the calibration set */
#define TAG_HI_MASK ((1u << (GDB_TAG_HI_BANK + 5)) - 1u)

typedef unsigned long long u64;

#ifdef __cplusplus
extern "C" {
#endif

void tb_pending_flush(void);

/* ----------------------------------------------------------------------------
 * Stimulus kinds
 * ------------------------------------------------------------------------- */
enum { STIM_RANDOM = 0, STIM_CLIP = 1, STIM_TONES = 2, STIM_ZERO = 3 };

/* ----------------------------------------------------------------------------
 * Table ids shared with the testbench
 * ------------------------------------------------------------------------- */
enum {
  TBL_PFB_USER = 0,
  TBL_PFB_FEED = 1,
  TBL_WGT_A = 2,
  TBL_WGT_B = 3,
  NUM_TBL = 4
};

/* ----------------------------------------------------------------------------
 * Expected step record
 * ------------------------------------------------------------------------- */
typedef struct {
  long long step;       /* absolute index since acquisition start, -1 empty */
  int acq;              /* acquisition the step belongs to */
  unsigned frame;
  int casc[NBEAT * 4];
  int tags[NBEAT * 2];
  int feed[HOP * 2];
  int casc_seen, feed_seen;
  int casc_next, feed_next;
  int casc_bad, casc_bad_first, casc_bad_last; /* beats that differ */
  int ref_casc[NBEAT * 4];
  int ref_feed[HOP * 2];
} step_rec_t;

/* ----------------------------------------------------------------------------
 * Upstream faults and held observations
 * ------------------------------------------------------------------------- */
enum { FAULT_TAG = 0, FAULT_OVERFLOW = 1, FAULT_SHORT = 2 };
#define MAX_FAULTS 16
#define PEND 16384

typedef struct {
  long long step;
  int beat;
  int kind;
  unsigned xor_lo;
} fault_t;

typedef struct {
  int v[7];
  long long cycle;
} casc_obs_t;

typedef struct {
  int tdata, tuser, last;
} feed_obs_t;

typedef struct {
  int count;
  double freq[8];
  double amp[8];
  double phase[8][112];
} tones_t;

static struct {
  unsigned seed;
  int position, length;
  int stim, amp;
  void *dut;
  void *up[7];
  int nup;
  /* acquisition */
  int acq;
  unsigned frame0;
  unsigned lane_mask;
  int strobed;          /* every lane of the mask has taken its strobe */
  int armed[NE];
  long long lane_n[NE];
  int lane_iq[NE][LANE_BUF][2];
  long long steps_done;
  /* expectations */
  step_rec_t *rec;
  int up_beats[RING][NBEAT * 4];
  int up_tags[RING][NBEAT * 2];
  long long up_step[RING];
  /* tables */
  unsigned *tbl[NUM_TBL];
  int tbl_len[NUM_TBL];
  unsigned *up_wgt[7];
  /* scoreboard */
  long long casc_beats, feed_samples, casc_steps, feed_steps;
  long long zeroed[GDB_FEED_K]; /* steps in which an owned bin was not written */
  long long errors;
  int shown;
  /* scenario */
  tones_t tones;
  int scen_steps, scen_a_scale, scen_s_scale;
  int scen_nslots;
  int scen_slot[NSLOT][4];
  int scen_fdelay[112];
  /* dumps */
  FILE *f_elem, *f_feed;
  /* signal levels of the expectations */
  double feed_power, casc_power;
  long long feed_count, casc_count;
  /* timing report */
  long long casc_first_cycle[RING];
  /* chip model behind the upstream chain */
  long long dut_steps, hold_from;
  unsigned dut_frame[RING];
  int up_ovf[RING];
  int up_short[RING];
  /* beat timing of the cascade, when the test gives it */
  int timed;
  long long casc_lat;           /* last element sample to local beat 0 */
  long long step_cycle[RING];   /* cycle the step's last element sample was taken */
  long long step_cycle_m[RING];
  long long up_cycle[RING][NBEAT];
  long long known;              /* last cycle whose cascade input is recorded */
  int stepped;                  /* the beamformer model ran step dut_steps */
  fault_t faults[MAX_FAULTS];
  int n_faults;
  /* observations waiting for their step to be modelled */
  casc_obs_t casc_q[PEND];
  int casc_qh, casc_qn;
  feed_obs_t feed_q[PEND];
  int feed_qh, feed_qn;
  /* reference tile on the new calibration set from the start */
  void *ref;
  int ref_on;
  int ref_seen[2][REF_STEPS];
  int ref_bad[2][REF_STEPS];
} tb;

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

static void error_msg(const char *fmt, ...)
{
  tb.errors++;
  if (tb.shown < MAX_ERRORS_SHOWN) {
    va_list ap;
    tb.shown++;
    printf("ERROR: ");
    va_start(ap, fmt);
    vprintf(fmt, ap);
    va_end(ap);
    printf("\n");
  }
}

static int round_away(double v)
{
  double r = v >= 0 ? floor(v + 0.5) : -floor(-v + 0.5);
  if (r > 8191) r = 8191;
  if (r < -8191) r = -8191;
  return (int)r;
}

/* ----------------------------------------------------------------------------
 * Element samples: global element e (0..111), n from the acquisition start
 * ------------------------------------------------------------------------- */
static void elem_iq(int e, long long n, int *i, int *q)
{
  u64 h = hash3(tb.seed, (u64)e, (u64)n + (u64)tb.acq * 0x1000000ULL);
  if (n < 0) {
    *i = (int)(h % 201) - 100;
    *q = (int)((h >> 20) % 201) - 100;
    return;
  }
  switch (tb.stim) {
  case STIM_CLIP: {
    /* the same full-scale sequence on every element adds up in the beam */
    u64 c = hash3(tb.seed, 0, (u64)n);
    *i = (c & 1) ? 8191 : -8192;
    *q = (c & 2) ? 8191 : -8192;
    break;
  }
  case STIM_TONES: {
    double si = 0, sq = 0;
    for (int t = 0; t < tb.tones.count; t++) {
      double ph = 2.0 * M_PI * tb.tones.freq[t] * (double)n / 32e6 +
                  tb.tones.phase[t][e];
      si += tb.tones.amp[t] * cos(ph);
      sq += tb.tones.amp[t] * sin(ph);
    }
    *i = round_away(si);
    *q = round_away(sq);
    break;
  }
  case STIM_ZERO:
    *i = 0;
    *q = 0;
    break;
  default: {
    int span = 2 * tb.amp + 1;
    *i = (int)(h % (u64)span) - tb.amp;
    *q = (int)((h >> 24) % (u64)span) - tb.amp;
  }
  }
}

static unsigned pack_tdata(int i, int q)
{
  return ((unsigned)i & 0x3FFFu) | (((unsigned)q & 0x3FFFu) << 16);
}

/* TDATA of lane l of the chip, n from the acquisition start; the junk bits
 * [15:14] and [31:30] are set at random because the chip ignores them */
int tb_elem_tdata(int lane, long long n)
{
  int i, q;
  elem_iq(tb.position * NE + lane, n, &i, &q);
  u64 h = hash3(tb.seed ^ 0x55, (u64)lane, (u64)n);
  unsigned junk = ((unsigned)(h & 3) << 14) | ((unsigned)((h >> 2) & 3) << 30);
  return (int)(pack_tdata(i, q) | junk);
}

/* ----------------------------------------------------------------------------
 * Tables
 * ------------------------------------------------------------------------- */
static int read_coefs(const char *path, unsigned *out, int need)
{
  FILE *f = fopen(path, "r");
  if (!f) {
    printf("ERROR: cannot open %s\n", path);
    tb.errors++;
    return 0;
  }
  char line[256];
  int n = 0;
  while (n < need && fgets(line, sizeof(line), f)) {
    char *p = line;
    while (*p == ' ' || *p == '\t') p++;
    if (*p == '#' || *p == '\n' || *p == '\r' || *p == 0) continue;
    long v = strtol(p, NULL, 0);
    out[n++] = (unsigned)v & 0x3FFFFu;
  }
  fclose(f);
  if (n != need) {
    printf("ERROR: %s holds %d coefficients, %d needed\n", path, n, need);
    tb.errors++;
  }
  return n;
}

int tb_load_pfb(const char *user_path, const char *feed_path)
{
  for (int s = 0; s < 2; s++) {
    int need = s ? GDB_FEED_COEFS : GDB_USER_COEFS;
    free(tb.tbl[s]);
    tb.tbl[s] = (unsigned *)calloc(need, sizeof(unsigned));
    tb.tbl_len[s] = need;
    if (read_coefs(s ? feed_path : user_path, tb.tbl[s], need) != need)
      return 0;
  }
  return 1;
}

/* weight word for tile, slot, element: kind 0 random, 1 worst case,
 * 2 scenario (filled separately), 3 zero */
static unsigned weight_word(int kind, int tile, int table, int slot, int e)
{
  u64 h = hash3(tb.seed ^ (0xA5A5ULL + (u64)table), (u64)(tile * NSLOT + slot),
                (u64)e);
  if (kind == 1) {
    /* w = 32767 - 32767j on every element gives the largest beamlet */
    return 0x80017FFFu;
  }
  if (kind == 3) return 0;
  return (unsigned)h;
}

void tb_make_weights(int table, int kind)
{
  int t = TBL_WGT_A + (table & 1);
  free(tb.tbl[t]);
  tb.tbl[t] = (unsigned *)calloc(NSLOT * WPS, sizeof(unsigned));
  tb.tbl_len[t] = NSLOT * WPS;
  for (int s = 0; s < NSLOT; s++)
    for (int e = 0; e < WPS; e++)
      tb.tbl[t][s * WPS + e] = weight_word(kind, tb.position, t, s, e);
  for (int u = 0; u < tb.nup; u++) {
    free(tb.up_wgt[u]);
    tb.up_wgt[u] = (unsigned *)calloc(NSLOT * WPS, sizeof(unsigned));
    for (int s = 0; s < NSLOT; s++)
      for (int e = 0; e < WPS; e++)
        tb.up_wgt[u][s * WPS + e] = weight_word(kind, u, t, s, e);
  }
}

int tb_tbl_len(int id) { return (id >= 0 && id < NUM_TBL) ? tb.tbl_len[id] : 0; }

int tb_tbl_word(int id, int idx)
{
  if (id < 0 || id >= NUM_TBL || idx < 0 || idx >= tb.tbl_len[id]) return 0;
  return (int)tb.tbl[id][idx];
}

/* ----------------------------------------------------------------------------
 * Scenario file of the accuracy test
 * ------------------------------------------------------------------------- */
int tb_scenario(const char *path)
{
  FILE *f = fopen(path, "r");
  if (!f) {
    printf("ERROR: cannot open %s\n", path);
    tb.errors++;
    return 0;
  }
  memset(&tb.tones, 0, sizeof(tb.tones));
  tb.scen_nslots = 0;
  memset(tb.scen_fdelay, 0, sizeof(tb.scen_fdelay));
  tb.scen_steps = 0;
  tb.scen_a_scale = 0xFF;
  tb.scen_s_scale = 0x7;
  /* weights of every tile start at zero */
  for (int t = TBL_WGT_A; t <= TBL_WGT_B; t++) {
    free(tb.tbl[t]);
    tb.tbl[t] = (unsigned *)calloc(NSLOT * WPS, sizeof(unsigned));
    tb.tbl_len[t] = NSLOT * WPS;
  }
  for (int u = 0; u < tb.nup; u++) {
    free(tb.up_wgt[u]);
    tb.up_wgt[u] = (unsigned *)calloc(NSLOT * WPS, sizeof(unsigned));
  }
  char line[512];
  int bad = 0;
  while (fgets(line, sizeof(line), f)) {
    char key[32];
    if (line[0] == '#' || sscanf(line, "%31s", key) != 1) continue;
    if (!strcmp(key, "scale")) {
      unsigned a, s;
      if (sscanf(line, "%*s %x %x", &a, &s) == 2) {
        tb.scen_a_scale = (int)a;
        tb.scen_s_scale = (int)s;
      } else bad++;
    } else if (!strcmp(key, "steps")) {
      if (sscanf(line, "%*s %d", &tb.scen_steps) != 1) bad++;
    } else if (!strcmp(key, "tone")) {
      int t;
      double fr, am;
      if (sscanf(line, "%*s %d %lf %lf", &t, &fr, &am) == 3 && t >= 0 && t < 8) {
        tb.tones.freq[t] = fr;
        tb.tones.amp[t] = am;
        if (t + 1 > tb.tones.count) tb.tones.count = t + 1;
      } else bad++;
    } else if (!strcmp(key, "phase")) {
      int t, e;
      double ph;
      if (sscanf(line, "%*s %d %d %lf", &t, &e, &ph) == 3 && t >= 0 && t < 8 &&
          e >= 0 && e < 112)
        tb.tones.phase[t][e] = ph;
      else bad++;
    } else if (!strcmp(key, "slot")) {
      int s, sub, bin, g;
      if (sscanf(line, "%*s %d %d %d %d", &s, &sub, &bin, &g) == 4 &&
          tb.scen_nslots < NSLOT) {
        tb.scen_slot[tb.scen_nslots][0] = s;
        tb.scen_slot[tb.scen_nslots][1] = sub;
        tb.scen_slot[tb.scen_nslots][2] = bin;
        tb.scen_slot[tb.scen_nslots][3] = g;
        tb.scen_nslots++;
      } else bad++;
    } else if (!strcmp(key, "weight")) {
      int s, e, wi, wq;
      if (sscanf(line, "%*s %d %d %d %d", &s, &e, &wi, &wq) == 4 && s >= 0 &&
          s < NSLOT && e >= 0 && e < 112) {
        unsigned w = ((unsigned)wi & 0xFFFFu) | (((unsigned)wq & 0xFFFFu) << 16);
        int tile = e / NE;
        if (tile == tb.position) tb.tbl[TBL_WGT_A][s * WPS + e % NE] = w;
        else if (tile < tb.nup) tb.up_wgt[tile][s * WPS + e % NE] = w;
      } else bad++;
    } else if (!strcmp(key, "fdelay")) {
      int e, d;
      if (sscanf(line, "%*s %d %d", &e, &d) == 2 && e >= 0 && e < 112 && d >= -256 &&
          d <= 255)
        tb.scen_fdelay[e] = d;
      else bad++;
    } else bad++;
  }
  fclose(f);
  if (bad) {
    printf("ERROR: %d malformed scenario records in %s\n", bad, path);
    tb.errors++;
  }
  tb.stim = STIM_TONES;
  return tb.scen_steps;
}

int tb_scen_a_scale(void) { return tb.scen_a_scale; }
int tb_scen_s_scale(void) { return tb.scen_s_scale; }
int tb_scen_nslots(void) { return tb.scen_nslots; }
int tb_scen_slot(int i, int field) { return tb.scen_slot[i][field & 3]; }
int tb_scen_fdelay(int e) { return (e >= 0 && e < 112) ? tb.scen_fdelay[e] : 0; }

/* standby fine delays of the scenario on every tile model, each with its
 * own elements; the chip's lanes are written by the testbench */
void tb_scen_fdelay_models(void)
{
  for (int l = 0; l < NE; l++) {
    gdb_tile_write_reg(tb.dut, 0x1C0 + 4 * l,
                       (unsigned)tb.scen_fdelay[tb.position * NE + l] & 0x1FFu);
    for (int u = 0; u < tb.nup; u++)
      gdb_tile_write_reg(tb.up[u], 0x1C0 + 4 * l, (unsigned)tb.scen_fdelay[u * NE + l] & 0x1FFu);
  }
}

/* ----------------------------------------------------------------------------
 * Setup
 * ------------------------------------------------------------------------- */
static int cmd_tile(void *t, unsigned w0, unsigned w1, unsigned w2, unsigned w3,
                    unsigned w4, unsigned w5, unsigned w6, const unsigned *tw,
                    int tl, int enabled)
{
  unsigned d[8] = {w0, w1, w2, w3, w4, w5, w6, 0};
  return gdb_tile_cmd(t, d, tw, tl, enabled);
}

void tb_init(int position, int length, int seed, int stim, int amp)
{
  tb.seed = (unsigned)seed;
  tb.position = position;
  tb.length = length;
  tb.stim = stim;
  tb.amp = amp;
  if (!tb.dut) tb.dut = gdb_tile_new();
  gdb_tile_reset(tb.dut);
  tb.nup = position;
  for (int u = 0; u < tb.nup; u++) {
    if (!tb.up[u]) tb.up[u] = gdb_tile_new();
    gdb_tile_reset(tb.up[u]);
  }
  tb.hold_from = 1LL << 62;
  tb.n_faults = 0;
  tb.timed = 0;
  tb.stepped = 0;
  tb.ref_on = 0;
  if (!tb.rec) tb.rec = (step_rec_t *)calloc(RING, sizeof(step_rec_t));
  for (int r = 0; r < RING; r++) {
    tb.rec[r].step = -1;
    tb.up_step[r] = -1;
    tb.step_cycle_m[r] = -1;
  }
  tb.acq = 0;
}

/* reset of the chip: the model of the chip returns to its reset state */
void tb_model_reset(void)
{
  gdb_tile_reset(tb.dut);
  for (int u = 0; u < tb.nup; u++) gdb_tile_reset(tb.up[u]);
}

/* upstream tiles take their chain command at hop latency hop */
void tb_up_chain(int hop)
{
  for (int u = 0; u < tb.nup; u++) {
    gdb_tile_write_reg(tb.up[u], 0x03C, (unsigned)hop);
    int role = u == 0 ? 0 : 1;
    int st = cmd_tile(tb.up[u], 1, (unsigned)u, (unsigned)tb.length,
                      (unsigned)role, 0, 0, 0, NULL, 0, 0);
    if (st != GDB_ST_OK) {
      printf("ERROR: upstream tile %d refused its chain command (%d)\n", u, st);
      tb.errors++;
    }
  }
}

/* register write on the chip model, mirrored on the upstream tiles except
 * for the lane enables */
void tb_model_reg(int offset, int value)
{
  gdb_tile_write_reg(tb.dut, offset, (unsigned)value);
  if (offset == 0x048) return;
  for (int u = 0; u < tb.nup; u++)
    gdb_tile_write_reg(tb.up[u], offset, (unsigned)value);
}

/* command on the chip model; tbl_avail is the number of table words the
 * chip can read before a bus error (-1: all); upstream tiles take the same
 * command with their own weights when mirror is set */
int tb_model_cmd(int w0, int w1, int w2, int w3, int w4, int w5, int w6,
                 int tbl_id, int tbl_avail, int enabled, int mirror)
{
  const unsigned *tw = NULL;
  int tl = 0;
  unsigned op = (unsigned)w0 & 0xFF;
  if (tbl_id >= 0 && tbl_id < NUM_TBL) {
    tw = tb.tbl[tbl_id];
    tl = tb.tbl_len[tbl_id];
    if (op == 3) {
      /* wload tables start at slot 0 of the table image */
      int first = w2 & 0xFFF;
      tw = tb.tbl[tbl_id] + first * WPS;
      tl = (NSLOT - first) * WPS;
    }
    if (tbl_avail >= 0 && tbl_avail < tl) tl = tbl_avail;
  }
  int st = cmd_tile(tb.dut, (unsigned)w0, (unsigned)w1, (unsigned)w2,
                    (unsigned)w3, (unsigned)w4, (unsigned)w5, (unsigned)w6, tw,
                    tl, enabled);
  int detail = gdb_tile_cmd_detail(tb.dut);
  if (mirror && op != 1) {
    for (int u = 0; u < tb.nup; u++) {
      const unsigned *uw = tw;
      int ul = tl;
      if (op == 3) {
        uw = tb.up_wgt[u] + (w2 & 0xFFF) * WPS;
        ul = (NSLOT - (w2 & 0xFFF)) * WPS;
      }
      cmd_tile(tb.up[u], (unsigned)w0, (unsigned)w1, (unsigned)w2,
               (unsigned)w3, (unsigned)w4, (unsigned)w5, (unsigned)w6, uw, ul,
               enabled);
    }
  }
  return st | (detail << 16);
}

/* the same, judged against the chip's ACQUIRED and FRAME_COUNT at the write,
 * for a write while the model runs behind the chip */
void tb_model_reg_at(int offset, int value, int acquired, int frame_count)
{
  gdb_tile_write_reg_at(tb.dut, offset, (unsigned)value, acquired, (unsigned)frame_count);
  for (int u = 0; u < tb.nup; u++)
    gdb_tile_write_reg_at(tb.up[u], offset, (unsigned)value, acquired, (unsigned)frame_count);
}

int tb_model_cal_status(void) { return (int)gdb_tile_cal_status(tb.dut); }

long long tb_model_counter(int idx)
{
  return (long long)gdb_tile_counter(tb.dut, idx);
}

void tb_model_lane_full(int lane, long long cycle) { gdb_tile_lane_full(tb.dut, lane, cycle); }

int tb_model_bank_valid(void) { return gdb_tile_bank_valid(tb.dut); }
int tb_model_chain(void) { return gdb_tile_chain(tb.dut); }
int tb_model_active_bank(void) { return gdb_tile_active_bank(tb.dut); }
int tb_model_next_frame(void) { return (int)gdb_tile_next_frame(tb.dut); }
int tb_model_preset_pending(void) { return gdb_tile_preset_pending(tb.dut); }
int tb_model_bin_owner(int bank, int bin) { return gdb_tile_bin_owner(tb.dut, bank, bin); }
int tb_model_hop_latency(void) { return (int)gdb_tile_reg_hop_latency(tb.dut); }
int tb_model_ecc_inject(void) { return (int)gdb_tile_reg_ecc_inject(tb.dut); }
int tb_model_shadow_rebuild(int bank, int slot)
{
  return gdb_tile_shadow_rebuild(tb.dut, bank, slot);
}

/* decode outcome of a stored code word: 0 clean, 1 corrected, 2
 * uncorrectable; kind 0 weight, 1 map, 2 slot shadow */
int tb_model_code_status(int kind, int bank, int slot, int elem)
{
  unsigned long long data;
  if (kind == 0)
    return gdb_ref_secded_decode(gdb_tile_wgt_code(tb.dut, bank, slot, elem), 32, &data);
  if (kind == 1)
    return gdb_ref_secded_decode(gdb_tile_map_code(tb.dut, bank, slot), 36, &data);
  return gdb_ref_secded_decode(gdb_tile_shadow_code(tb.dut, bank, slot), 32, &data);
}

/* ----------------------------------------------------------------------------
 * Acquisition and element ports
 * ------------------------------------------------------------------------- */
void tb_acq_arm(int frame0, int lane_mask)
{
  tb_pending_flush();
  tb.acq++;
  tb.dut_steps = 0;
  tb.stepped = 0;
  tb.hold_from = 1LL << 62;
  tb.n_faults = 0;
  tb.frame0 = (unsigned)frame0;
  tb.lane_mask = (unsigned)lane_mask & ((1u << NE) - 1u);
  tb.steps_done = 0;
  tb.strobed = 0;
  for (int l = 0; l < NE; l++) {
    tb.armed[l] = 0;
    tb.lane_n[l] = 0;
  }
  gdb_tile_arm(tb.dut);
  if (tb.ref_on) gdb_tile_arm(tb.ref);
  /* the upstream models stand for other tiles, whose frames the test sets */
  for (int u = 0; u < tb.nup; u++) gdb_tile_start(tb.up[u], tb.frame0);
  for (int r = 0; r < RING; r++) {
    tb.rec[r].step = -1;
    tb.up_step[r] = -1;
    tb.step_cycle_m[r] = -1;
  }
}

int tb_acq_id(void) { return tb.acq; }

/* The strobe has been taken on every lane of the acquisition: the models
 * number its first frame here, so a disable before step 0 leaves it
 * numbered. frame0 is what the test expects. */
static void acq_strobe(void)
{
  tb.strobed = 1;
  if (!gdb_tile_strobe(tb.dut)) return;
  if (tb.ref_on) gdb_tile_strobe(tb.ref);
  if (gdb_tile_frame(tb.dut) != tb.frame0)
    error_msg("acquisition %d starts frame %u by the model, the test expects %u", tb.acq,
              gdb_tile_frame(tb.dut), tb.frame0);
}

/* lane mask of the acquisition changes (a lane is dropped by software) */
void tb_acq_lanes(int lane_mask) { tb.lane_mask = (unsigned)lane_mask & ((1u << NE) - 1u); }

static void dump_elem(int e, long long n, int i, int q)
{
  if (tb.f_elem) fprintf(tb.f_elem, "%d %lld %d %d\n", e, n, i, q);
}

/* Upstream tiles of step m; the last one's output is what the chip's
 * cascade input receives, with any injected tag error */
static void run_up_step(long long m)
{
  int raw[NE * UM * 2];
  static int up_out[NBEAT * 4], up_tags[NBEAT * 2];
  int have_up = 0;
  for (int u = 0; u < tb.nup; u++) {
    for (int e = 0; e < NE; e++)
      for (int s = 0; s < UM; s++) {
        int i, q;
        elem_iq(u * NE + e, UM * m + s, &i, &q);
        raw[(e * UM + s) * 2] = i;
        raw[(e * UM + s) * 2 + 1] = q;
        dump_elem(u * NE + e, UM * m + s, i, q);
      }
    gdb_tile_step(tb.up[u], raw);
    gdb_tile_cascade_tags(tb.up[u], have_up ? up_out : NULL, have_up ? up_tags : NULL,
                          up_out, up_tags);
    have_up = 1;
  }
  if (tb.nup == 0) return;
  int r = (int)(m % RING);
  memcpy(tb.up_beats[r], up_out, sizeof(up_out));
  memcpy(tb.up_tags[r], up_tags, sizeof(up_tags));
  tb.up_step[r] = m;
  tb.up_ovf[r] = -1;
  tb.up_short[r] = -1;
  for (int b = 0; b < NBEAT; b++) tb.up_cycle[r][b] = -1;
  for (int k = 0; k < tb.n_faults; k++) {
    if (tb.faults[k].step != m) continue;
    if (tb.faults[k].kind == FAULT_TAG) {
      int b0 = tb.faults[k].beat < 0 ? 0 : tb.faults[k].beat;
      int b1 = tb.faults[k].beat < 0 ? NBEAT - 1 : tb.faults[k].beat;
      for (int b = b0; b <= b1; b++) tb.up_tags[r][2 * b] ^= tb.faults[k].xor_lo;
    } else if (tb.faults[k].kind == FAULT_SHORT) {
      tb.up_short[r] = tb.faults[k].beat;
    } else {
      tb.up_ovf[r] = tb.faults[k].beat;
    }
  }
}

static void drain_pending(void);

/* The chip's model of step m up to the beamformer */
static void dut_step_local(long long m)
{
  int raw[NE * UM * 2];
  int r = (int)(m % RING);
  for (int e = 0; e < NE; e++)
    for (int s = 0; s < UM; s++) {
      long long n = UM * m + s;
      int i = 0, q = 0;
      if ((tb.lane_mask >> e) & 1) {
        i = tb.lane_iq[e][n % LANE_BUF][0];
        q = tb.lane_iq[e][n % LANE_BUF][1];
      }
      raw[(e * UM + s) * 2] = i;
      raw[(e * UM + s) * 2 + 1] = q;
      dump_elem(tb.position * NE + e, n, (tb.lane_mask >> e) & 1 ? sext(i, 14) : 0,
                (tb.lane_mask >> e) & 1 ? sext(q, 14) : 0);
    }
  gdb_tile_step(tb.dut, raw);
  if (tb.ref_on) gdb_tile_step(tb.ref, raw);
  tb.dut_frame[r] = gdb_tile_frame(tb.dut);
}

/* overflow and cut of the upstream step in ring slot r, for the next cascade */
static void up_faults(int r)
{
  if (tb.up_ovf[r] >= 0) gdb_tile_up_overflow(tb.dut, tb.up_ovf[r]);
  if (tb.up_short[r] >= 0) gdb_tile_up_short(tb.dut, tb.up_short[r]);
}

/* Beat timing of step m for the model's cascade. Returns 0 while the
 * outcome needs cycles still to come. */
static int dut_step_timed(long long m)
{
  int r = (int)(m % RING), rn = (int)((m + 1) % RING), rp = (int)((m + RING - 1) % RING);
  if (!tb.timed || tb.nup == 0 || tb.up_step[r] != m) return 1;
  if (tb.step_cycle_m[r] != m) return 0;
  gdb_casc_time_t tm;
  tm.local0 = tb.step_cycle[r] + tb.casc_lat;
  tm.next_local0 = tb.step_cycle_m[rn] == m + 1 ? tb.step_cycle[rn] + tb.casc_lat : -1;
  tm.up = tb.up_cycle[r];
  tm.prev_up = m > 0 && tb.up_step[rp] == m - 1 ? tb.up_cycle[rp] : NULL;
  tm.next_up0 = tb.up_step[rn] == m + 1 ? tb.up_cycle[rn][0] : -1;
  tm.known = tb.known;
  up_faults(r);
  int st = gdb_tile_casc_time(tb.dut, tb.up_tags[r], &tm);
  if (st < 0) error_msg("upstream step %lld is outside the timed pairing rule", m);
  return st != 0;
}

/* The rest of step m: cascade, switch and synthesis */
static void dut_step_out(long long m)
{
  int r = (int)(m % RING);
  int have_up = tb.nup > 0 && tb.up_step[r] == m;
  if (tb.nup > 0 && !have_up)
    error_msg("upstream of step %lld was not modelled before the chip's", m);
  step_rec_t *rec = &tb.rec[r];
  rec->step = m;
  rec->acq = tb.acq;
  rec->frame = tb.dut_frame[r];
  if (have_up) up_faults(r);
  long long alone_before = (long long)gdb_tile_counter(tb.dut, 31);
  gdb_tile_cascade_tags(tb.dut, have_up ? tb.up_beats[r] : NULL,
                        have_up ? tb.up_tags[r] : NULL, rec->casc, rec->tags);
  if (tb.timed) {
    int alone = 0, first_alone = -1, last_alone = -1;
    for (int b = 0; b < NBEAT; b++) {
      if (!((rec->tags[2 * b + 1] >> (GDB_TAG_HI_BANK + 3)) & 1)) continue;
      if (first_alone < 0) first_alone = b;
      last_alone = b;
      alone++;
    }
    long long counted = (long long)gdb_tile_counter(tb.dut, 31) - alone_before;
    if (alone)
      printf("model step %lld: %d beats alone (beats %d to %d), %lld counted as local_alone\n",
             m, alone, first_alone, last_alone, counted);
  }
  int zeroed[GDB_FEED_K];
  gdb_tile_feeder(tb.dut, rec->feed, zeroed);
  for (int b = 0; b < GDB_FEED_K; b++) tb.zeroed[b] += zeroed[b];
  if (tb.ref_on) {
    int ref_tags[NBEAT * 2];
    gdb_tile_cascade_tags(tb.ref, NULL, NULL, rec->ref_casc, ref_tags);
    gdb_tile_feeder(tb.ref, rec->ref_feed, zeroed);
  }
  for (int i = 0; i < HOP * 2; i++) tb.feed_power += (double)rec->feed[i] * rec->feed[i];
  for (int i = 0; i < NBEAT * 4; i++) tb.casc_power += (double)rec->casc[i] * rec->casc[i];
  tb.feed_count += HOP * 2;
  tb.casc_count += NBEAT * 4;
  rec->casc_seen = 0;
  rec->casc_bad = 0;
  rec->feed_seen = 0;
  rec->casc_next = 0;
  rec->feed_next = 0;
  tb.dut_steps = m + 1;
  drain_pending();
}

/* Runs the chip's model up to the hold. With beat timing a step's cascade
 * waits for the cycles that decide it, and the next step waits behind it. */
static void run_dut_due(void)
{
  while (tb.dut_steps < tb.steps_done) {
    long long m = tb.dut_steps;
    if (!tb.stepped) {
      if (m >= tb.hold_from) break;
      dut_step_local(m);
      tb.stepped = 1;
    }
    if (!dut_step_timed(m)) break;
    dut_step_out(m);
    tb.stepped = 0;
  }
}

/* The chip's model stops before step m until tb_dut_release. Returns 0 when
 * the model has already started step m. */
int tb_dut_hold(long long m)
{
  if (tb.dut_steps > m || (tb.stepped && tb.dut_steps == m)) return 0;
  tb.hold_from = m;
  return 1;
}

void tb_dut_release(void)
{
  tb.hold_from = 1LL << 62;
  run_dut_due();
}

long long tb_dut_steps(void) { return tb.dut_steps; }

/* frame and step of the last step the chip's model ran */
int tb_dut_frame(void) { return (int)gdb_tile_frame(tb.dut); }
int tb_dut_step(void) { return gdb_tile_step_num(tb.dut); }

/* frame of step m as modelled by the upstream chain or the chip */
int tb_step_frame(long long m) { return (int)tb.dut_frame[m % RING]; }

/* sample accepted on lane l; returns the absolute step completed by it, or
 * -1. tuser is the frame strobe. */
long long tb_accept(int lane, int tdata, int tuser)
{
  if (lane < 0 || lane >= NE) return -1;
  if (!tb.armed[lane]) {
    if (!tuser) return -1;
    tb.armed[lane] = 1;
    tb.lane_n[lane] = 0;
  }
  if (!tb.strobed && tb.lane_mask != 0) {
    int all = 1;
    for (int l = 0; l < NE; l++)
      if (((tb.lane_mask >> l) & 1) && !tb.armed[l]) all = 0;
    if (all) acq_strobe();
  }
  long long n = tb.lane_n[lane]++;
  tb.lane_iq[lane][n % LANE_BUF][0] = tdata & 0x3FFF;
  tb.lane_iq[lane][n % LANE_BUF][1] = (tdata >> 16) & 0x3FFF;
  if (tuser && n != 0 && (n % FRAME_LEN) != 0) {
    error_msg("lane %d strobe at sample %lld of the acquisition", lane, n);
  }
  /* a step is complete when every enabled lane holds the last sample of it */
  long long m = tb.steps_done;
  long long need = UM * (m + 1);
  for (int l = 0; l < NE; l++)
    if (((tb.lane_mask >> l) & 1) && (!tb.armed[l] || tb.lane_n[l] < need))
      return -1;
  if (tb.lane_mask == 0) return -1;
  run_up_step(m);
  tb.steps_done++;
  run_dut_due();
  return m;
}

long long tb_steps_done(void) { return tb.steps_done; }

/* samples accepted on a lane since its strobe in this acquisition */
long long tb_lane_count(int lane)
{
  if (lane < 0 || lane >= NE || !tb.armed[lane]) return 0;
  return tb.lane_n[lane];
}

/* ----------------------------------------------------------------------------
 * Upstream beats for the cascade input
 * ------------------------------------------------------------------------- */
int tb_up_ready(long long m)
{
  return m >= 0 && tb.up_step[m % RING] == m;
}

void tb_up_beat(long long m, int beat, int *i0, int *q0, int *i1, int *q1,
                int *tag_lo, int *tag_hi)
{
  int r = (int)(m % RING);
  const int *b = &tb.up_beats[r][beat * 4];
  *i0 = b[0];
  *q0 = b[1];
  *i1 = b[2];
  *q1 = b[3];
  *tag_lo = tb.up_tags[r][beat * 2];
  *tag_hi = tb.up_tags[r][beat * 2 + 1];
}

/* ----------------------------------------------------------------------------
 * Beat timing of the cascade
 * ------------------------------------------------------------------------- */
/* The model pairs cascade beats by their cycles from now on. Local beat 0 of
 * a step is due latency cycles after the step's last element sample. */
void tb_casc_timed(int latency)
{
  tb.timed = 1;
  tb.casc_lat = latency;
}

/* last element sample of step m taken in cycle */
void tb_step_seen(long long m, long long cycle)
{
  tb.step_cycle[m % RING] = cycle;
  tb.step_cycle_m[m % RING] = m;
}

/* upstream beat of step m taken at the cascade input in cycle; a beat of a
 * step that an acquisition start has dropped is not recorded */
void tb_up_taken(long long m, int beat, long long cycle)
{
  if (m < 0 || tb.up_step[m % RING] != m || beat < 0 || beat >= NBEAT) return;
  tb.up_cycle[m % RING][beat] = cycle;
}

/* every cascade input beat up to cycle is recorded */
void tb_casc_tick(long long cycle)
{
  tb.known = cycle;
  if (tb.timed) run_dut_due();
}

/* ----------------------------------------------------------------------------
 * Beamlets captured at the cascade output
 * ------------------------------------------------------------------------- */
#define CAP_STEPS 64
#define CAP_SLOTS 256

static struct {
  int on, first, count;
  int val[CAP_STEPS][CAP_SLOTS][2];
  int ref[CAP_STEPS][CAP_SLOTS][2];
  unsigned char seen[CAP_STEPS][CAP_SLOTS];
} cap;

/* slots first to first + count - 1 of every step from now on */
void tb_cap_start(int first, int count)
{
  memset(cap.val, 0, sizeof(cap.val));
  memset(cap.seen, 0, sizeof(cap.seen));
  cap.on = 1;
  cap.first = first;
  cap.count = count < 0 ? 0 : (count > CAP_SLOTS ? CAP_SLOTS : count);
}

static void cap_beat(long long m, int beat, const int got[4])
{
  if (!cap.on || m < 0 || m >= CAP_STEPS) return;
  for (int p = 0; p < 2; p++) {
    int k = 2 * beat + p - cap.first;
    if (k < 0 || k >= cap.count) continue;
    cap.val[m][k][0] = got[2 * p];
    cap.val[m][k][1] = got[2 * p + 1];
    cap.seen[m][k] = 1;
  }
}

/* the capture of this run becomes the reference of the next */
void tb_cap_keep(void) { memcpy(cap.ref, cap.val, sizeof(cap.ref)); }

/* slot samples of steps m0 to m1 missing or differing from the reference */
long long tb_cap_diff(int m0, int m1)
{
  long long n = 0;
  for (int m = m0; m <= m1 && m < CAP_STEPS; m++)
    for (int k = 0; k < cap.count; k++)
      if (!cap.seen[m][k] || cap.val[m][k][0] != cap.ref[m][k][0] ||
          cap.val[m][k][1] != cap.ref[m][k][1])
        n++;
  return n;
}

/* sums of z_a conj(z_b) and of both powers over steps m0 to m1; returns the
 * number of steps missing */
static int cap_sums(int a, int b, int m0, int m1, double *re, double *im, double *pa,
                    double *pb)
{
  int missing = 0;
  *re = *im = *pa = *pb = 0;
  a -= cap.first;
  b -= cap.first;
  if (a < 0 || b < 0 || a >= cap.count || b >= cap.count) return m1 - m0 + 1;
  for (int m = m0; m <= m1 && m < CAP_STEPS; m++) {
    if (!cap.seen[m][a] || !cap.seen[m][b]) {
      missing++;
      continue;
    }
    double ai = cap.val[m][a][0], aq = cap.val[m][a][1];
    double bi = cap.val[m][b][0], bq = cap.val[m][b][1];
    *re += ai * bi + aq * bq;
    *im += aq * bi - ai * bq;
    *pa += ai * ai + aq * aq;
    *pb += bi * bi + bq * bq;
  }
  return missing;
}

/* phase of slot a against slot b in degrees, -180 to 180 */
double tb_cap_phase(int a, int b, int m0, int m1)
{
  double re, im, pa, pb;
  if (cap_sums(a, b, m0, m1, &re, &im, &pa, &pb)) error_msg("slots %d, %d not captured", a, b);
  return atan2(im, re) * 180.0 / M_PI;
}

/* amplitude of slot a against slot b in dB */
double tb_cap_gain_db(int a, int b, int m0, int m1)
{
  double re, im, pa, pb;
  if (cap_sums(a, b, m0, m1, &re, &im, &pa, &pb)) error_msg("slots %d, %d not captured", a, b);
  return (pa > 0 && pb > 0) ? 10.0 * log10(pa / pb) : -999.0;
}

/* RMS magnitude of a slot in LSB */
double tb_cap_level(int a, int m0, int m1)
{
  double re, im, pa, pb;
  int missing = cap_sums(a, a, m0, m1, &re, &im, &pa, &pb);
  int n = m1 - m0 + 1 - missing;
  return n > 0 ? sqrt(pa / n) : 0;
}

/* ----------------------------------------------------------------------------
 * Reference tile on the new calibration set
 * ------------------------------------------------------------------------- */
/* The reference becomes a copy of the chip's model, which then adopts its
 * standby set at once. It runs on the same samples from the next
 * acquisition start, so it gives the outputs of the new set in steady state.
 * Only a tile without upstream tiles is supported. */
void tb_ref_start(void)
{
  if (tb.nup != 0) {
    error_msg("the reference tile needs position 0, not %d", tb.position);
    return;
  }
  if (!tb.ref) tb.ref = gdb_tile_new();
  gdb_tile_copy(tb.ref, tb.dut);
  gdb_tile_write_reg(tb.ref, 0x070, 0);
  if ((gdb_tile_cal_status(tb.ref) & 0xFF) != GDB_ST_OK)
    error_msg("reference tile refused its adoption, CAL_STATUS %03x",
              gdb_tile_cal_status(tb.ref));
  memset(tb.ref_seen, 0, sizeof(tb.ref_seen));
  memset(tb.ref_bad, 0, sizeof(tb.ref_bad));
  tb.ref_on = 1;
}

/* one chip output (0 cascade beat, 1 feeder sample) of step m against the
 * reference */
static void ref_compare(int kind, long long m, const int *got, const int *ref, int n)
{
  if (m < 0 || m >= REF_STEPS) return;
  tb.ref_seen[kind][m]++;
  for (int i = 0; i < n; i++)
    if (got[i] != ref[i]) {
      tb.ref_bad[kind][m]++;
      return;
    }
}

/* outputs of step m seen, and those that differ from the reference */
int tb_ref_seen(int kind, int m)
{
  return (m >= 0 && m < REF_STEPS) ? tb.ref_seen[kind & 1][m] : 0;
}

int tb_ref_bad(int kind, int m) { return (m >= 0 && m < REF_STEPS) ? tb.ref_bad[kind & 1][m] : 0; }

/* ----------------------------------------------------------------------------
 * Scoreboards
 * ------------------------------------------------------------------------- */
static step_rec_t *find_step(unsigned frame, unsigned step, unsigned frame_mask)
{
  step_rec_t *best = NULL;
  for (int r = 0; r < RING; r++) {
    step_rec_t *s = &tb.rec[r];
    if (s->step < 0 || s->acq != tb.acq) continue;
    if (((s->frame & frame_mask) == (frame & frame_mask)) &&
        ((unsigned)(s->step & 255) == step)) {
      if (!best || s->step > best->step) best = s;
    }
  }
  return best;
}

/* one cascade output beat; returns the number of new errors */
static int casc_check(int i0, int q0, int i1, int q1, int tag_lo, int tag_hi,
                      int last, long long cycle)
{
  long long before = tb.errors;
  unsigned frame = (unsigned)tag_lo & 0xFFFF;
  unsigned step = ((unsigned)tag_lo >> 16) & 0xFF;
  int beat = (int)((((unsigned)tag_lo >> 24) & 0xFF) |
                   (((unsigned)tag_hi & ((1u << GDB_TAG_HI_BANK) - 1u)) << 8));
  step_rec_t *s = find_step(frame, step, 0xFFFF);
  tb.casc_beats++;
  if (!s) {
    error_msg("cascade beat of frame %u step %u beat %d matches no modelled step",
              frame, step, beat);
    return (int)(tb.errors - before);
  }
  if (beat == 0) tb.casc_first_cycle[s->step % RING] = cycle;
  if (beat != s->casc_next)
    error_msg("cascade step %lld: beat %d where %d was due", s->step, beat,
              s->casc_next);
  int b = beat < NBEAT ? beat : NBEAT - 1;
  const int *e = &s->casc[b * 4];
  int got[4] = {sext((unsigned)i0, 24), sext((unsigned)q0, 24),
                sext((unsigned)i1, 24), sext((unsigned)q1, 24)};
  cap_beat(s->step, b, got);
  if (tb.ref_on) ref_compare(0, s->step, got, &s->ref_casc[b * 4], 4);
  if (got[0] != e[0] || got[1] != e[1] || got[2] != e[2] || got[3] != e[3])
    error_msg("cascade step %lld beat %d: data (%d,%d,%d,%d) expected (%d,%d,%d,%d)",
              s->step, beat, got[0], got[1], got[2], got[3], e[0], e[1], e[2], e[3]);
  if ((unsigned)tag_lo != (unsigned)s->tags[b * 2] ||
      ((unsigned)tag_hi & TAG_HI_MASK) != ((unsigned)s->tags[b * 2 + 1] & TAG_HI_MASK))
    error_msg("cascade step %lld beat %d: tag %02x_%08x expected %02x_%08x",
              s->step, beat, (unsigned)tag_hi & TAG_HI_MASK, (unsigned)tag_lo,
              (unsigned)s->tags[b * 2 + 1] & TAG_HI_MASK, (unsigned)s->tags[b * 2]);
  if (last != (beat == NBEAT - 1))
    error_msg("cascade step %lld beat %d: TLAST %d", s->step, beat, last);
  s->casc_next = beat + 1;
  s->casc_seen++;
  if (tb.errors != before) {
    if (s->casc_bad++ == 0) s->casc_bad_first = beat;
    s->casc_bad_last = beat;
  }
  if (s->casc_seen == NBEAT) tb.casc_steps++;
  if (s->casc_seen == NBEAT && s->casc_bad)
    printf("cascade step %lld: %d beats differ from the model, beats %d to %d\n", s->step,
           s->casc_bad, s->casc_bad_first, s->casc_bad_last);
  return (int)(tb.errors - before);
}

long long tb_casc_first_cycle(long long m) { return tb.casc_first_cycle[m % RING]; }

/* one feeder sample */
static int feed_check(int tdata, int tuser, int last)
{
  long long before = tb.errors;
  unsigned step = (unsigned)tuser & 0xFF;
  unsigned frame = ((unsigned)tuser >> 8) & 0xFF;
  step_rec_t *s = find_step(frame, step, 0xFF);
  tb.feed_samples++;
  if (!s) {
    error_msg("feeder sample of frame %u step %u matches no modelled step", frame,
              step);
    return (int)(tb.errors - before);
  }
  int n = s->feed_next;
  int gi = sext((unsigned)tdata & 0xFFFF, 16), gq = sext((unsigned)tdata >> 16, 16);
  if (n < HOP) {
    int got[2] = {gi, gq};
    if (tb.ref_on) ref_compare(1, s->step, got, &s->ref_feed[2 * n], 2);
    if (gi != s->feed[2 * n] || gq != s->feed[2 * n + 1])
      error_msg("feeder step %lld sample %d: (%d,%d) expected (%d,%d)", s->step, n,
                gi, gq, s->feed[2 * n], s->feed[2 * n + 1]);
  }
  if (n >= HOP)
    error_msg("feeder step %lld: sample %d past the end of the step", s->step, n);
  if (last != (n == HOP - 1))
    error_msg("feeder step %lld sample %d: TLAST %d", s->step, n, last);
  if (tb.f_feed) fprintf(tb.f_feed, "%lld %d %d %d\n", s->step, n, gi, gq);
  s->feed_next = n + 1;
  s->feed_seen++;
  if (s->feed_seen == HOP) tb.feed_steps++;
  return (int)(tb.errors - before);
}

static step_rec_t *casc_rec(int tag_lo)
{
  return find_step((unsigned)tag_lo & 0xFFFF, ((unsigned)tag_lo >> 16) & 0xFF, 0xFFFF);
}

static step_rec_t *feed_rec(int tuser)
{
  return find_step(((unsigned)tuser >> 8) & 0xFF, (unsigned)tuser & 0xFF, 0xFF);
}

/* An observation whose step the chip's model has not run yet (it is held
 * behind a commit) waits, in order, until it has. */
int tb_casc_check(int i0, int q0, int i1, int q1, int tag_lo, int tag_hi,
                  int last, long long cycle)
{
  if (tb.casc_qn == 0 && casc_rec(tag_lo))
    return casc_check(i0, q0, i1, q1, tag_lo, tag_hi, last, cycle);
  if (tb.casc_qn == PEND) {
    error_msg("more than %d cascade beats wait for the model", PEND);
    return 1;
  }
  casc_obs_t *o = &tb.casc_q[(tb.casc_qh + tb.casc_qn++) % PEND];
  int v[7] = {i0, q0, i1, q1, tag_lo, tag_hi, last};
  memcpy(o->v, v, sizeof(v));
  o->cycle = cycle;
  return 0;
}

int tb_feed_check(int tdata, int tuser, int last)
{
  if (tb.feed_qn == 0 && feed_rec(tuser)) return feed_check(tdata, tuser, last);
  if (tb.feed_qn == PEND) {
    error_msg("more than %d feeder samples wait for the model", PEND);
    return 1;
  }
  feed_obs_t *o = &tb.feed_q[(tb.feed_qh + tb.feed_qn++) % PEND];
  o->tdata = tdata;
  o->tuser = tuser;
  o->last = last;
  return 0;
}

static void drain_pending(void)
{
  while (tb.casc_qn > 0) {
    casc_obs_t *o = &tb.casc_q[tb.casc_qh];
    if (!casc_rec(o->v[4])) break;
    casc_check(o->v[0], o->v[1], o->v[2], o->v[3], o->v[4], o->v[5], o->v[6], o->cycle);
    tb.casc_qh = (tb.casc_qh + 1) % PEND;
    tb.casc_qn--;
  }
  while (tb.feed_qn > 0) {
    feed_obs_t *o = &tb.feed_q[tb.feed_qh];
    if (!feed_rec(o->tuser)) break;
    feed_check(o->tdata, o->tuser, o->last);
    tb.feed_qh = (tb.feed_qh + 1) % PEND;
    tb.feed_qn--;
  }
}

/* Every held observation is checked now; one whose step was never modelled
 * is an error. */
void tb_pending_flush(void)
{
  drain_pending();
  while (tb.casc_qn > 0) {
    casc_obs_t *o = &tb.casc_q[tb.casc_qh];
    casc_check(o->v[0], o->v[1], o->v[2], o->v[3], o->v[4], o->v[5], o->v[6], o->cycle);
    tb.casc_qh = (tb.casc_qh + 1) % PEND;
    tb.casc_qn--;
  }
  while (tb.feed_qn > 0) {
    feed_obs_t *o = &tb.feed_q[tb.feed_qh];
    feed_check(o->tdata, o->tuser, o->last);
    tb.feed_qh = (tb.feed_qh + 1) % PEND;
    tb.feed_qn--;
  }
}

int tb_pending(void) { return tb.casc_qn + tb.feed_qn; }

/* ----------------------------------------------------------------------------
 * Commit scheduler
 * ------------------------------------------------------------------------- */
/* commit while enabled on the chip's model, executed with the beamformer
 * in step pos_step of frame pos_frame (pos_valid 0: no step started yet) */
int tb_model_commit(int bank, int frame, int pos_valid, int pos_frame, int pos_step)
{
  unsigned d[8] = {5, (unsigned)bank & 1, (unsigned)frame, 0, 0, 0, 0, 0};
  return gdb_tile_cmd_at(tb.dut, d, NULL, 0, 1, pos_valid, (unsigned)pos_frame, pos_step);
}

/* the same commit on the upstream tiles whose bit is set in mask, each at
 * its own modelled position; returns the first status other than OK */
int tb_up_commit(int bank, int frame, int mask)
{
  unsigned d[8] = {5, (unsigned)bank & 1, (unsigned)frame, 0, 0, 0, 0, 0};
  int worst = GDB_ST_OK;
  for (int u = 0; u < tb.nup; u++) {
    if (!((mask >> u) & 1)) continue;
    int st = gdb_tile_cmd(tb.up[u], d, NULL, 0, 1);
    if (st != GDB_ST_OK && worst == GDB_ST_OK) worst = st;
  }
  return worst;
}

/* ENABLED clears on the chip and on the upstream tiles */
void tb_model_disable(void)
{
  gdb_tile_disable(tb.dut);
  if (tb.ref_on) gdb_tile_disable(tb.ref);
  for (int u = 0; u < tb.nup; u++) gdb_tile_disable(tb.up[u]);
}

/* upstream step m: beat with its frame tag XORed (kind 0, beat -1 for every
 * beat of the step), the beat that finds the skew FIFO full (kind 1, on
 * the chip's model only) or the number of beats sent of a step cut short
 * (kind 2, the testbench stops the step there) */
void tb_up_fault(long long m, int beat, int kind, int xor_lo)
{
  if (tb.n_faults == MAX_FAULTS) {
    error_msg("more than %d upstream faults", MAX_FAULTS);
    return;
  }
  fault_t *f = &tb.faults[tb.n_faults++];
  f->step = m;
  f->beat = beat;
  f->kind = kind;
  f->xor_lo = (unsigned)xor_lo;
}

int tb_model_commit_status(void) { return (int)gdb_tile_commit_status(tb.dut); }
int tb_model_commit_frame(void) { return (int)gdb_tile_commit_frame(tb.dut); }
int tb_model_irq(void) { return (int)gdb_tile_irq(tb.dut); }
int tb_model_degraded(void) { return gdb_tile_degraded(tb.dut); }
int tb_model_sealed(void) { return gdb_tile_sealed(tb.dut); }
int tb_up_active_bank(int u) { return u < tb.nup ? gdb_tile_active_bank(tb.up[u]) : -1; }

/* a check by the testbench itself */
void tb_error(void) { tb.errors++; }

long long tb_errors(void) { return tb.errors; }

/* RMS of the expected feeder and cascade values, I and Q together */
double tb_feed_rms(void) { return tb.feed_count ? sqrt(tb.feed_power / tb.feed_count) : 0; }
double tb_casc_rms(void) { return tb.casc_count ? sqrt(tb.casc_power / tb.casc_count) : 0; }
long long tb_casc_steps(void) { return tb.casc_steps; }
long long tb_feed_steps(void) { return tb.feed_steps; }
long long tb_zeroed_steps(int bin) { return tb.zeroed[bin % GDB_FEED_K]; }
long long tb_casc_beats(void) { return tb.casc_beats; }
long long tb_feed_samples(void) { return tb.feed_samples; }

/* ----------------------------------------------------------------------------
 * Dumps
 * ------------------------------------------------------------------------- */
void tb_dump_open(const char *dir)
{
  char path[1024];
  snprintf(path, sizeof(path), "%s/elements.txt", dir);
  tb.f_elem = fopen(path, "w");
  snprintf(path, sizeof(path), "%s/feeder.txt", dir);
  tb.f_feed = fopen(path, "w");
  if (!tb.f_elem || !tb.f_feed) {
    printf("ERROR: cannot write the dumps in %s\n", dir);
    tb.errors++;
  }
}

void tb_dump_close(void)
{
  if (tb.f_elem) fclose(tb.f_elem);
  if (tb.f_feed) fclose(tb.f_feed);
  tb.f_elem = NULL;
  tb.f_feed = NULL;
}

#ifdef __cplusplus
}
#endif
