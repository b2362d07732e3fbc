/* -----------------------------------------------------------------------------
 * gdb_model.c : primitives, FFTs, fine delay and SECDED of the model
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"

#include <math.h>
#include <stdlib.h>

/* ---------------------------------------------------------------------------
 * Rounding and saturation (1.1, 1.2)
 * ------------------------------------------------------------------------- */
long long gdb_ref_rnd_ll(long long a, int s)
{
  if (s <= 0) return a;
  long long p = 1LL << s;
  long long q = a >> s; /* arithmetic shift = floor */
  long long r = a - q * p;
  long long half = 1LL << (s - 1);
  if (r > half) return q + 1;
  if (r < half) return q;
  return q + (q & 1);
}

int gdb_ref_rnd(long long a, int s) { return (int)gdb_ref_rnd_ll(a, s); }

int gdb_ref_sat(long long a, int w, int *count)
{
  long long m = (1LL << (w - 1)) - 1;
  if (a > m) {
    if (count) (*count)++;
    return (int)m;
  }
  if (a < -m) {
    if (count) (*count)++;
    return (int)-m;
  }
  return (int)a;
}

int gdb_ref_rs(long long a, int s, int w, int *count)
{
  return gdb_ref_sat(gdb_ref_rnd_ll(a, s), w, count);
}

int gdb_ref_bitrev(int v, int bits)
{
  int r = 0;
  for (int b = 0; b < bits; b++)
    if (v & (1 << b)) r |= 1 << (bits - 1 - b);
  return r;
}

/* ---------------------------------------------------------------------------
 * Twiddles (1.4). R() rounds halves away from zero (C round()).
 * ------------------------------------------------------------------------- */
static int tw_init = 0;
static int tw_a_i[GDB_USER_K], tw_a_q[GDB_USER_K];
static int tw_s_i[GDB_FEED_K / 2], tw_s_q[GDB_FEED_K / 2];

static void tw_build(void)
{
  if (tw_init) return;
  const double pi = 3.14159265358979323846;
  for (int e = 0; e < GDB_USER_K; e++) {
    tw_a_i[e] = (int)round(65536.0 * cos(2.0 * pi * e / (double)GDB_USER_K));
    tw_a_q[e] = (int)round(-65536.0 * sin(2.0 * pi * e / (double)GDB_USER_K));
  }
  for (int e = 0; e < GDB_FEED_K / 2; e++) {
    tw_s_i[e] = (int)round(65536.0 * cos(2.0 * pi * e / (double)GDB_FEED_K));
    tw_s_q[e] = (int)round(65536.0 * sin(2.0 * pi * e / (double)GDB_FEED_K));
  }
  tw_init = 1;
}

void gdb_ref_tw_a(int e, int *wi, int *wq)
{
  tw_build();
  *wi = tw_a_i[e & (GDB_USER_K - 1)];
  *wq = tw_a_q[e & (GDB_USER_K - 1)];
}

void gdb_ref_tw_s(int e, int *wi, int *wq)
{
  tw_build();
  *wi = tw_s_i[e & (GDB_FEED_K / 2 - 1)];
  *wq = tw_s_q[e & (GDB_FEED_K / 2 - 1)];
}

/* T(a, W): exact complex product then S(., 16, 18) on I and Q */
static void twiddle(int *ai, int *aq, int wi, int wq, int *cnt)
{
  long long pi = (long long)*ai * wi - (long long)*aq * wq;
  long long pq = (long long)*ai * wq + (long long)*aq * wi;
  *ai = gdb_ref_rs(pi, 16, 18, cnt);
  *aq = gdb_ref_rs(pq, 16, 18, cnt);
}

/* ---------------------------------------------------------------------------
 * Analysis FFT (4.2) and correction (4.3)
 * ------------------------------------------------------------------------- */
int gdb_ref_fft_a_raw(const int in_iq[2 * GDB_USER_K], int scale, int out_iq[2 * GDB_USER_K])
{
  int ai[GDB_USER_K], aq[GDB_USER_K];
  int cnt = 0;
  tw_build();
  for (int r = 0; r < GDB_USER_K; r++) {
    ai[r] = in_iq[2 * r];
    aq[r] = in_iq[2 * r + 1];
  }
  for (int P = 0; P < GDB_FFT_A_STAGES / 2; P++) {
    int N = GDB_USER_K >> (2 * P);
    int Q = N / 4;
    int h = N / 2;
    int sh0 = (scale >> (2 * P)) & 1;
    int sh1 = (scale >> (2 * P + 1)) & 1;
    int mul = 1 << (2 * P);
    for (int b = 0; b < GDB_USER_K; b += N) {
      /* stage 2P */
      for (int n = 0; n < h; n++) {
        int i0 = b + n, i1 = b + n + h;
        long long x0i = ai[i0], x0q = aq[i0], x1i = ai[i1], x1q = aq[i1];
        ai[i0] = gdb_ref_rs(x0i + x1i, sh0, 18, &cnt);
        aq[i0] = gdb_ref_rs(x0q + x1q, sh0, 18, &cnt);
        ai[i1] = gdb_ref_rs(x0i - x1i, sh0, 18, &cnt);
        aq[i1] = gdb_ref_rs(x0q - x1q, sh0, 18, &cnt);
      }
      /* stage 2P+1 */
      for (int n1 = 0; n1 < 2; n1++) {
        for (int n3 = 0; n3 < Q; n3++) {
          int i0 = b + n1 * h + n3;
          int i1 = i0 + Q;
          long long y0i = ai[i0], y0q = aq[i0];
          long long y1i = ai[i1], y1q = aq[i1];
          if (n1 == 1) { /* multiply by -j: (i, q) -> (q, -i) */
            long long t = y1i;
            y1i = y1q;
            y1q = -t;
          }
          ai[i0] = gdb_ref_rs(y0i + y1i, sh1, 18, &cnt);
          aq[i0] = gdb_ref_rs(y0q + y1q, sh1, 18, &cnt);
          ai[i1] = gdb_ref_rs(y0i - y1i, sh1, 18, &cnt);
          aq[i1] = gdb_ref_rs(y0q - y1q, sh1, 18, &cnt);
        }
      }
      /* twiddle */
      for (int n1 = 0; n1 < 2; n1++)
        for (int n2 = 0; n2 < 2; n2++)
          for (int n3 = 0; n3 < Q; n3++) {
            int i = b + n1 * h + n2 * Q + n3;
            int e = n3 * (n1 + 2 * n2) * mul;
            twiddle(&ai[i], &aq[i], tw_a_i[e], tw_a_q[e], &cnt);
          }
    }
  }
  for (int i = 0; i < GDB_USER_K; i++) {
    out_iq[2 * i] = ai[i];
    out_iq[2 * i + 1] = aq[i];
  }
  return cnt;
}

int gdb_ref_fft_a(const int in_iq[2 * GDB_USER_K], int scale, int step,
                  int out_iq[2 * GDB_USER_K])
{
  int cnt = gdb_ref_fft_a_raw(in_iq, scale, out_iq);
  if (step & 1) {
    for (int i = 0; i < GDB_USER_K; i++) {
      int k = gdb_ref_bitrev(i, GDB_FFT_A_STAGES);
      if (k & 1) {
        out_iq[2 * i] = -out_iq[2 * i];
        out_iq[2 * i + 1] = -out_iq[2 * i + 1];
      }
    }
  }
  return cnt;
}

/* ---------------------------------------------------------------------------
 * Fine delay (4.4)
 * ------------------------------------------------------------------------- */
#define FDLY_COARSE 64
#define FDLY_FINE   256

static int fdly_init = 0;
static int fdly_a_i[FDLY_COARSE], fdly_a_q[FDLY_COARSE];
static int fdly_b_i[FDLY_FINE], fdly_b_q[FDLY_FINE];

static void fdly_build(void)
{
  if (fdly_init) return;
  const double pi = 3.14159265358979323846;
  for (int h = 0; h < FDLY_COARSE; h++) {
    fdly_a_i[h] = (int)round(65536.0 * cos(2.0 * pi * h / 256.0));
    fdly_a_q[h] = (int)round(65536.0 * sin(2.0 * pi * h / 256.0));
  }
  for (int l = 0; l < FDLY_FINE; l++) {
    fdly_b_i[l] = (int)round(65536.0 * cos(2.0 * pi * l / 65536.0));
    fdly_b_q[l] = (int)round(65536.0 * sin(2.0 * pi * l / 65536.0));
  }
  fdly_init = 1;
}

void gdb_model_fdly_factor(int sub, int fdelay, int *vi, int *vq)
{
  fdly_build();
  int c = sub < GDB_USER_K / 2 ? sub : sub - GDB_USER_K;
  int p = ((-c * fdelay * (65536 / (256 * GDB_USER_K))) % 65536 + 65536) % 65536;
  int q = p >> 14;
  int h = (p >> 8) & (FDLY_COARSE - 1);
  int l = p & (FDLY_FINE - 1);

  long long pi = (long long)fdly_a_i[h] * fdly_b_i[l] - (long long)fdly_a_q[h] * fdly_b_q[l];
  long long pq = (long long)fdly_a_i[h] * fdly_b_q[l] + (long long)fdly_a_q[h] * fdly_b_i[l];
  int ui = gdb_ref_rnd(pi, 16);
  int uq = gdb_ref_rnd(pq, 16);

  switch (q) {
  case 0: *vi = ui;  *vq = uq;  break;
  case 1: *vi = -uq; *vq = ui;  break;
  case 2: *vi = -ui; *vq = -uq; break;
  default: *vi = uq; *vq = -ui; break;
  }
}

void gdb_model_fdly(int32_t xi, int32_t xq, int sub, int fdelay, int32_t *zi, int32_t *zq,
                    int *sat_count)
{
  int vi, vq;
  int cnt = 0;
  gdb_model_fdly_factor(sub, fdelay, &vi, &vq);
  *zi = gdb_ref_rs((long long)xi * vi - (long long)xq * vq, 16, 18, &cnt);
  *zq = gdb_ref_rs((long long)xi * vq + (long long)xq * vi, 16, 18, &cnt);
  if (sat_count) *sat_count = cnt;
}

/* ---------------------------------------------------------------------------
 * Inverse FFT (8.1)
 * ------------------------------------------------------------------------- */
int gdb_ref_fft_s(const int in_iq[2 * GDB_FEED_K], int scale, int out_iq[2 * GDB_FEED_K])
{
  static int ai[GDB_FEED_K], aq[GDB_FEED_K];
  int cnt = 0;
  tw_build();
  for (int i = 0; i < GDB_FEED_K; i++) {
    int b = gdb_ref_bitrev(i, GDB_FFT_S_STAGES);
    ai[i] = in_iq[2 * b];
    aq[i] = in_iq[2 * b + 1];
  }
  for (int s = 0; s < GDB_FFT_S_STAGES; s++) {
    int D = 1 << s;
    int sh = (scale >> s) & 1;
    for (int b = 0; b < GDB_FEED_K; b += 2 * D) {
      for (int j = 0; j < D; j++) {
        int e = j * (GDB_FEED_K / 2) / D;
        int ti = ai[b + j + D], tq = aq[b + j + D];
        twiddle(&ti, &tq, tw_s_i[e], tw_s_q[e], &cnt);
        long long xi = ai[b + j], xq = aq[b + j];
        ai[b + j] = gdb_ref_rs(xi + ti, sh, 18, &cnt);
        aq[b + j] = gdb_ref_rs(xq + tq, sh, 18, &cnt);
        ai[b + j + D] = gdb_ref_rs(xi - ti, sh, 18, &cnt);
        aq[b + j + D] = gdb_ref_rs(xq - tq, sh, 18, &cnt);
      }
    }
  }
  for (int n = 0; n < GDB_FEED_K; n++) {
    out_iq[2 * n] = ai[n];
    out_iq[2 * n + 1] = aq[n];
  }
  return cnt;
}

/* ---------------------------------------------------------------------------
 * SECDED (9)
 * ------------------------------------------------------------------------- */
static int col_init = 0;
static int cols[56];
static unsigned long long check_mask[7];

static int popc(unsigned v)
{
  int c = 0;
  while (v) {
    c += v & 1;
    v >>= 1;
  }
  return c;
}

static void col_build(void)
{
  if (col_init) return;
  int n = 0;
  for (int v = 0; v < 128; v++)
    if (popc((unsigned)v) == 3) cols[n++] = v;
  for (int v = 0; v < 128; v++)
    if (popc((unsigned)v) == 5) cols[n++] = v;
  for (int d = 0; d < 56; d++)
    for (int j = 0; j < 7; j++)
      if ((cols[d] >> j) & 1) check_mask[j] |= 1ULL << d;
  col_init = 1;
}

int gdb_ref_secded_column(int d)
{
  col_build();
  if (d < 0 || d >= 56) return 0;
  return cols[d];
}

int gdb_ref_secded_check(unsigned long long data, int data_w)
{
  col_build();
  if (data_w < 64) data &= (1ULL << data_w) - 1;
  /* check bit j is the parity of the data bits whose column holds bit j */
  int c = 0;
  for (int j = 0; j < 7; j++)
    c |= __builtin_parityll(data & check_mask[j]) << j;
  return c;
}

unsigned long long gdb_ref_secded_encode(unsigned long long data, int data_w)
{
  unsigned long long mask = (data_w >= 64) ? ~0ULL : ((1ULL << data_w) - 1);
  data &= mask;
  return data | ((unsigned long long)gdb_ref_secded_check(data, data_w) << data_w);
}

int gdb_ref_secded_decode(unsigned long long code, int data_w,
                          unsigned long long *data)
{
  unsigned long long mask = (1ULL << data_w) - 1;
  unsigned long long d = code & mask;
  int stored = (int)((code >> data_w) & 0x7F);
  int syn = stored ^ gdb_ref_secded_check(d, data_w);
  int st;
  if (syn == 0) {
    st = 0;
  } else if (popc((unsigned)syn) == 1) {
    st = 1;
  } else {
    st = 2;
    for (int b = 0; b < data_w; b++)
      if (cols[b] == syn) {
        d ^= 1ULL << b;
        st = 1;
        break;
      }
  }
  if (data) *data = d;
  return st;
}
