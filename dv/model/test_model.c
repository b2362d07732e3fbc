/* -----------------------------------------------------------------------------
 * test_model.c : self-test of the C reference model
 *
 * Exits non-zero on any failure.
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"
#include "gdb_model_cov.h"
#include "gdb_model_mon.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int fails = 0;
static int checks = 0;

#define CHECK(cond, ...)                                                       \
  do {                                                                         \
    checks++;                                                                  \
    if (!(cond)) {                                                             \
      fails++;                                                                 \
      if (fails < 60) {                                                        \
        printf("FAIL %s:%d: ", __FILE__, __LINE__);                            \
        printf(__VA_ARGS__);                                                   \
        printf("\n");                                                          \
      }                                                                        \
    }                                                                          \
  } while (0)

#define CHECK_EQ(a, b)                                                         \
  do {                                                                         \
    long long va_ = (long long)(a), vb_ = (long long)(b);                      \
    CHECK(va_ == vb_, "%s = %lld, expected %s = %lld", #a, va_, #b, vb_);      \
  } while (0)

static const double PI = 3.14159265358979323846;

/* simple reproducible random numbers */
static unsigned long long rng_state = 0x9E3779B97F4A7C15ULL;
static unsigned rnd32(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned)(rng_state >> 16);
}
static int rrange(int lo, int hi) { return lo + (int)(rnd32() % (unsigned)(hi - lo + 1)); }

/* ---------------------------------------------------------------------------
 * 1. Rounding and saturation
 * ------------------------------------------------------------------------- */
static void test_round_sat(void)
{
  /* worked by hand: ties go to the even neighbour */
  CHECK_EQ(gdb_ref_rnd(5, 0), 5);
  CHECK_EQ(gdb_ref_rnd(-5, 0), -5);
  CHECK_EQ(gdb_ref_rnd(5, 1), 2);    /* 2.5  -> 2 */
  CHECK_EQ(gdb_ref_rnd(7, 1), 4);    /* 3.5  -> 4 */
  CHECK_EQ(gdb_ref_rnd(-5, 1), -2);  /* -2.5 -> -2 */
  CHECK_EQ(gdb_ref_rnd(-7, 1), -4);  /* -3.5 -> -4 */
  CHECK_EQ(gdb_ref_rnd(6, 2), 2);    /* 1.5  -> 2 */
  CHECK_EQ(gdb_ref_rnd(10, 2), 2);   /* 2.5  -> 2 */
  CHECK_EQ(gdb_ref_rnd(9, 2), 2);    /* 2.25 -> 2 */
  CHECK_EQ(gdb_ref_rnd(11, 2), 3);   /* 2.75 -> 3 */
  CHECK_EQ(gdb_ref_rnd(-9, 2), -2);  /* -2.25 -> -2 */
  CHECK_EQ(gdb_ref_rnd(-10, 2), -2); /* -2.5 -> -2 */
  CHECK_EQ(gdb_ref_rnd(-6, 2), -2);  /* -1.5 -> -2 */
  CHECK_EQ(gdb_ref_rnd(-11, 2), -3); /* -2.75 -> -3 */
  CHECK_EQ(gdb_ref_rnd(1, 1), 0);    /* 0.5 -> 0 */
  CHECK_EQ(gdb_ref_rnd(3, 1), 2);    /* 1.5 -> 2 */
  CHECK_EQ(gdb_ref_rnd(-1, 1), 0);   /* -0.5 -> 0 */
  CHECK_EQ(gdb_ref_rnd(-3, 1), -2);  /* -1.5 -> -2 */
  /* 1000 * 16384 / 2^18 = 62.5 -> 62 ; 15.5 -> 16 */
  CHECK_EQ(gdb_ref_rnd(16384000LL, 18), 62);
  CHECK_EQ(gdb_ref_rnd(62LL * 65536, 18), 16);
  /* large value: 2^40 + 2^23 over 2^24 = 65536.5 -> 65536 */
  CHECK_EQ(gdb_ref_rnd((1LL << 40) + (1LL << 23), 24), 65536);
  CHECK_EQ(gdb_ref_rnd((1LL << 40) + (3LL << 23), 24), 65538);

  /* hardware formula (a + 2^(s-1) - 1 + a[s]) >>> s */
  for (int k = 0; k < 20000; k++) {
    long long a = (long long)(int)rnd32() * (rrange(0, 1) ? 1 : 977);
    int s = rrange(0, 20);
    long long hw = s == 0 ? a : (a + (1LL << (s - 1)) - 1 + ((a >> s) & 1)) >> s;
    CHECK(gdb_ref_rnd_ll(a, s) == hw, "rnd(%lld,%d)", a, s);
  }

  int c = 0;
  CHECK_EQ(gdb_ref_sat(131071, 18, &c), 131071);
  CHECK_EQ(c, 0);
  CHECK_EQ(gdb_ref_sat(131072, 18, &c), 131071);
  CHECK_EQ(c, 1);
  CHECK_EQ(gdb_ref_sat(-131072, 18, &c), -131071);
  CHECK_EQ(c, 2);
  CHECK_EQ(gdb_ref_sat(-131071, 18, &c), -131071);
  CHECK_EQ(c, 2);
  CHECK_EQ(gdb_ref_sat(8388608, 24, &c), 8388607);
  CHECK_EQ(gdb_ref_sat(-(1LL << 40), 24, &c), -8388607);
  CHECK_EQ(c, 4);
  CHECK_EQ(gdb_ref_sat(-32768, 16, NULL), -32767);
  /* S(): unit gain on the ingress: 8191 * 16384 >> 12 = 32764 ; -8192 -> -32768 -> sat */
  c = 0;
  CHECK_EQ(gdb_ref_rs(8191LL * 16384, 12, 16, &c), 32764);
  CHECK_EQ(c, 0);
  CHECK_EQ(gdb_ref_rs(-8192LL * 16384, 12, 16, &c), -32767);
  CHECK_EQ(c, 1);
  /* rounding then saturation: 131071.5 rounds to 131072 and saturates */
  CHECK_EQ(gdb_ref_rs(262143, 1, 18, &c), 131071);
  CHECK_EQ(c, 2);
  /* 131070.5 -> 131070 (even), no saturation */
  CHECK_EQ(gdb_ref_rs(262141, 1, 18, &c), 131070);
  CHECK_EQ(c, 2);

  /* twiddles */
  int wi, wq;
  gdb_ref_tw_a(0, &wi, &wq);
  CHECK(wi == 65536 && wq == 0, "tw_a(0)");
  gdb_ref_tw_a(64, &wi, &wq);
  CHECK(wi == 0 && wq == -65536, "tw_a(64) = %d,%d", wi, wq);
  gdb_ref_tw_a(32, &wi, &wq); /* 46340.95 */
  CHECK(wi == 46341 && wq == -46341, "tw_a(32) = %d,%d", wi, wq);
  gdb_ref_tw_s(512, &wi, &wq);
  CHECK(wi == 0 && wq == 65536, "tw_s(512) = %d,%d", wi, wq);
  gdb_ref_tw_s(256, &wi, &wq);
  CHECK(wi == 46341 && wq == 46341, "tw_s(256) = %d,%d", wi, wq);
  gdb_ref_tw_a(1, &wi, &wq); /* 65536 cos(2pi/256) = 65516.26 ; sin = 1608.3 */
  CHECK(wi == 65516 && wq == -1608, "tw_a(1) = %d,%d", wi, wq);

  CHECK_EQ(gdb_ref_bitrev(1, 8), 128);
  CHECK_EQ(gdb_ref_bitrev(0x0F, 8), 0xF0);
  CHECK_EQ(gdb_ref_bitrev(1, 11), 1024);
}

/* ---------------------------------------------------------------------------
 * 2. SECDED
 * ------------------------------------------------------------------------- */
static int popcount7(int v)
{
  int c = 0;
  for (int b = 0; b < 7; b++) c += (v >> b) & 1;
  return c;
}

static void secded_word(unsigned long long data, int w)
{
  int cw = w + 7;
  unsigned long long code = gdb_ref_secded_encode(data, w);
  unsigned long long d;
  CHECK_EQ(code & ((1ULL << w) - 1), data);
  CHECK_EQ(gdb_ref_secded_decode(code, w, &d), 0);
  CHECK_EQ(d, data);
  for (int b = 0; b < cw; b++) {
    int st = gdb_ref_secded_decode(code ^ (1ULL << b), w, &d);
    CHECK(st == 1 && d == data, "single error w=%d bit %d st %d", w, b, st);
  }
  for (int b0 = 0; b0 < cw; b0++)
    for (int b1 = b0 + 1; b1 < cw; b1++) {
      int st = gdb_ref_secded_decode(code ^ (1ULL << b0) ^ (1ULL << b1), w, &d);
      CHECK(st == 2, "double error w=%d bits %d,%d st %d", w, b0, b1, st);
    }
}

static void test_secded(void)
{
  static const int first[] = {7, 11, 13, 14, 19, 21, 22, 25, 26, 28, 35, 37, 38,
                              41, 42, 44, 49, 50, 52, 56, 67, 69, 70, 73, 74,
                              76, 81, 82, 84, 88, 97, 98, 100, 104, 112};
  for (int d = 0; d < 35; d++) CHECK_EQ(gdb_ref_secded_column(d), first[d]);
  /* weight-five values follow: 31, 47, 55, 59, 61, ... */
  CHECK_EQ(gdb_ref_secded_column(35), 31);
  CHECK_EQ(gdb_ref_secded_column(36), 47);
  CHECK_EQ(gdb_ref_secded_column(37), 55);
  /* check bits by hand */
  CHECK_EQ(gdb_ref_secded_encode(1, 32), 1ULL | (7ULL << 32));
  CHECK_EQ(gdb_ref_secded_encode(3, 32), 3ULL | ((7ULL ^ 11ULL) << 32));
  CHECK_EQ(gdb_ref_secded_encode(1ULL << 35, 36), (1ULL << 35) | (31ULL << 36));
  CHECK_EQ(gdb_ref_secded_encode(0, 36), 0);
  CHECK_EQ(gdb_ref_secded_encode(0xFFFFFFFFULL, 32) >> 32,
           (7 ^ 11 ^ 13 ^ 14 ^ 19 ^ 21 ^ 22 ^ 25 ^ 26 ^ 28 ^ 35 ^ 37 ^ 38 ^ 41 ^
            42 ^ 44 ^ 49 ^ 50 ^ 52 ^ 56 ^ 67 ^ 69 ^ 70 ^ 73 ^ 74 ^ 76 ^ 81 ^
            82 ^ 84 ^ 88 ^ 97 ^ 98));
  /* data bit 5 (column 21 = 0010101) flipped: syndrome 21, corrected */
  unsigned long long d;
  unsigned long long code = gdb_ref_secded_encode(0x12345678ULL, 32);
  CHECK_EQ(gdb_ref_secded_decode(code ^ (1ULL << 5), 32, &d), 1);
  CHECK_EQ(d, 0x12345678ULL);
  /* check bit 2 flipped: weight-one syndrome, data unchanged */
  CHECK_EQ(gdb_ref_secded_decode(code ^ (1ULL << 34), 32, &d), 1);
  CHECK_EQ(d, 0x12345678ULL);
  /* syndrome equal to an unused weight-3 column (104, column 33) is
   * uncorrectable in the 32-bit code: flip the check bits 3, 5 and 6 */
  CHECK_EQ(gdb_ref_secded_decode(code ^ (104ULL << 32), 32, &d), 2);
  /* all pairs for a few words of each code */
  for (int k = 0; k < 4; k++) {
    unsigned long long v = ((unsigned long long)rnd32() << 32) | rnd32();
    secded_word(v & 0xFFFFFFFFULL, 32);
    secded_word(v & 0xFFFFFFFFFULL, 36);
  }
  secded_word(0, 32);
  secded_word(0xFFFFFFFFFULL, 36);
  /* every column has odd weight and is distinct (Hsiao) */
  for (int a = 0; a < 36; a++) {
    CHECK((popcount7(gdb_ref_secded_column(a)) & 1) == 1, "odd weight %d", a);
    for (int b = a + 1; b < 36; b++)
      CHECK(gdb_ref_secded_column(a) != gdb_ref_secded_column(b), "distinct");
  }
}

/* ---------------------------------------------------------------------------
 * 3. FFTs against a double-precision DFT
 * ------------------------------------------------------------------------- */
static void dft(const int *in, int n, int sign, double div, double *out)
{
  for (int k = 0; k < n; k++) {
    double re = 0, im = 0;
    for (int r = 0; r < n; r++) {
      double a = sign * 2.0 * PI * (double)(((long long)r * k) % n) / n;
      re += in[2 * r] * cos(a) - in[2 * r + 1] * sin(a);
      im += in[2 * r] * sin(a) + in[2 * r + 1] * cos(a);
    }
    out[2 * k] = re / div;
    out[2 * k + 1] = im / div;
  }
}

static void test_fft_a(void)
{
  int in[512], out[512];
  double ref[512];
  /* random inputs, scale 0 and scale 0xFF */
  for (int sc = 0; sc < 2; sc++) {
    double maxe = 0, se = 0;
    int n = 0;
    for (int tr = 0; tr < 10; tr++) {
      int amp = sc ? 100000 : 400;
      for (int r = 0; r < 512; r++) in[r] = rrange(-amp, amp);
      int step = tr & 1;
      int cnt = gdb_ref_fft_a(in, sc ? 0xFF : 0, step, out);
      CHECK_EQ(cnt, 0);
      dft(in, 256, -1, sc ? 256.0 : 1.0, ref);
      for (int k = 0; k < 256; k++) {
        int i = gdb_ref_bitrev(k, 8);
        double sg = ((k * step) & 1) ? -1.0 : 1.0;
        for (int c = 0; c < 2; c++) {
          double e = fabs(sg * ref[2 * k + c] - out[2 * i + c]);
          if (e > maxe) maxe = e;
          se += e * e;
          n++;
        }
      }
    }
    double rms = sqrt(se / n);
    printf("fft_a scale %s: max error %.2f LSB, rms %.2f LSB\n", sc ? "FF" : "00",
           maxe, rms);
    if (sc) CHECK(maxe <= 3.0 && rms < 1.0, "fft_a FF error %g %g", maxe, rms);
    else CHECK(maxe <= 20.0 && rms < 4.0, "fft_a 00 error %g %g", maxe, rms);
  }

  /* exact cases: impulse at r = 0 gives every bin the impulse value */
  memset(in, 0, sizeof(in));
  in[0] = 1234;
  in[1] = -567;
  CHECK_EQ(gdb_ref_fft_a(in, 0, 0, out), 0);
  for (int i = 0; i < 256; i++)
    CHECK(out[2 * i] == 1234 && out[2 * i + 1] == -567, "impulse pos %d", i);
  /* odd step: odd bins (positions i >= 128) negated */
  gdb_ref_fft_a(in, 0, 3, out);
  for (int i = 0; i < 256; i++) {
    int s = (i >= 128) ? -1 : 1;
    CHECK(out[2 * i] == s * 1234 && out[2 * i + 1] == s * -567, "odd step %d", i);
  }
  /* impulse at r = 128 on an odd step: every corrected bin is +v */
  memset(in, 0, sizeof(in));
  in[256] = 2000;
  gdb_ref_fft_a(in, 0, 1, out);
  for (int i = 0; i < 256; i++)
    CHECK(out[2 * i] == 2000 && out[2 * i + 1] == 0, "shifted impulse %d", i);
  /* DC: bin 0 (position 0) = 256 v, others 0; scale FF: bin 0 = v exactly */
  for (int r = 0; r < 256; r++) {
    in[2 * r] = 300;
    in[2 * r + 1] = -200;
  }
  CHECK_EQ(gdb_ref_fft_a(in, 0, 0, out), 0);
  CHECK(out[0] == 76800 && out[1] == -51200, "dc %d %d", out[0], out[1]);
  for (int i = 1; i < 256; i++)
    CHECK(out[2 * i] == 0 && out[2 * i + 1] == 0, "dc zero %d", i);
  gdb_ref_fft_a(in, 0xFF, 1, out);
  CHECK(out[0] == 300 && out[1] == -200, "dc FF %d %d", out[0], out[1]);

  /* saturation: DC 1000 unscaled reaches 256000 in stage 7 on I and Q of
   * position 0 only: two saturations, bin 0 = 131071 */
  for (int r = 0; r < 256; r++) {
    in[2 * r] = 1000;
    in[2 * r + 1] = -1000;
  }
  CHECK_EQ(gdb_ref_fft_a(in, 0, 0, out), 2);
  CHECK(out[0] == 131071 && out[1] == -131071, "sat dc %d %d", out[0], out[1]);
  /* with stage 7 shifting only: 128000 fits, no saturation, 128000 exact */
  CHECK_EQ(gdb_ref_fft_a(in, 0x80, 0, out), 0);
  CHECK(out[0] == 128000 && out[1] == -128000, "dc sh7 %d", out[0]);

  /* -131072 at the input (not producible by the filter), odd step, scale 0:
   * stage 0 clamps it to -131071 at positions 0 and 128 (two saturations),
   * every position holds -131071, odd bins negated to +131071 exactly */
  memset(in, 0, sizeof(in));
  in[0] = -131072;
  CHECK_EQ(gdb_ref_fft_a(in, 0, 1, out), 2);
  for (int i = 0; i < 256; i++) {
    int e = (i >= 128) ? 131071 : -131071;
    CHECK(out[2 * i] == e && out[2 * i + 1] == 0, "min in pos %d = %d", i,
          out[2 * i]);
  }
  /* same value in Q at r = 128 (odd bins negative before the correction) */
  memset(in, 0, sizeof(in));
  in[257] = -131072;
  CHECK_EQ(gdb_ref_fft_a(in, 0, 1, out), 2);
  for (int i = 0; i < 256; i++) {
    /* stage 0: a[0] = 0 + x = -131071 (sat), a[128] = 0 - x = +131071 (sat);
     * bin k odd (i >= 128) holds +131071 and is negated on the odd step */
    CHECK(out[2 * i] == 0 && out[2 * i + 1] == -131071, "min Q pos %d = %d", i,
          out[2 * i + 1]);
  }
  /* with the default scale the shift absorbs it: no saturation */
  memset(in, 0, sizeof(in));
  in[0] = -131072;
  CHECK_EQ(gdb_ref_fft_a(in, 0xFF, 1, out), 0);
  /* -131072 >> 8 stages with convergent rounding = -512 */
  CHECK(out[0] == -512 && out[2 * 128] == 512, "min FF %d %d", out[0], out[256]);
  /* full-scale odd-bin tone on an odd step: k = 1, I and Q both at
   * +-131071, scale FF, result positive near 131071 and never -131072 */
  for (int r = 0; r < 256; r++) {
    in[2 * r] = (int)lround(131071.0 * cos(2 * PI * r / 256));
    in[2 * r + 1] = (int)lround(131071.0 * sin(2 * PI * r / 256));
  }
  gdb_ref_fft_a(in, 0xFF, 1, out);
  int i1 = gdb_ref_bitrev(1, 8);
  CHECK(out[2 * i1] < -131000 + 0 || out[2 * i1] > -131072, "tone");
  CHECK(abs(out[2 * i1] + 131071) <= 3, "tone odd bin odd step %d", out[2 * i1]);
  for (int i = 0; i < 512; i++) CHECK(out[i] != -131072, "no -131072");
}

static void test_fft_s(void)
{
  static int in[4096], out[4096];
  static double ref[4096];
  struct {
    int scale, amp;
    double div, maxe, rms;
  } cases[3] = {{0, 20, 1.0, 48.0, 10.0},
                {0x7FF, 30000, 2048.0, 3.0, 1.0},
                {0x007, 4000, 8.0, 48.0, 12.0}};
  for (int cs = 0; cs < 3; cs++) {
    double maxe = 0, se = 0;
    int n = 0;
    for (int tr = 0; tr < 2; tr++) {
      for (int b = 0; b < 4096; b++) in[b] = rrange(-cases[cs].amp, cases[cs].amp);
      int cnt = gdb_ref_fft_s(in, cases[cs].scale, out);
      CHECK_EQ(cnt, 0);
      dft(in, 2048, 1, cases[cs].div, ref);
      for (int i = 0; i < 4096; i++) {
        double e = fabs(ref[i] - out[i]);
        if (e > maxe) maxe = e;
        se += e * e;
        n++;
      }
    }
    double rms = sqrt(se / n);
    printf("fft_s scale %03X: max error %.2f LSB, rms %.2f LSB\n",
           cases[cs].scale, maxe, rms);
    CHECK(maxe <= cases[cs].maxe && rms < cases[cs].rms, "fft_s %03X: %g %g",
          cases[cs].scale, maxe, rms);
  }
  /* exact: bin 0 only gives a constant */
  memset(in, 0, sizeof(in));
  in[0] = 62;
  in[1] = -7;
  CHECK_EQ(gdb_ref_fft_s(in, 0, out), 0);
  for (int n = 0; n < 2048; n++)
    CHECK(out[2 * n] == 62 && out[2 * n + 1] == -7, "fft_s dc %d", n);
  /* bin 1024 only: alternating sign, exact */
  memset(in, 0, sizeof(in));
  in[2048] = 100;
  CHECK_EQ(gdb_ref_fft_s(in, 0, out), 0);
  for (int n = 0; n < 2048; n++)
    CHECK(out[2 * n] == ((n & 1) ? -100 : 100) && out[2 * n + 1] == 0,
          "fft_s nyq %d = %d", n, out[2 * n]);
  /* -131072 at bin 0, scale 0: stage 0 clamps A[0] and A[1], 2 saturations */
  memset(in, 0, sizeof(in));
  in[0] = -131072;
  CHECK_EQ(gdb_ref_fft_s(in, 0, out), 2);
  for (int n = 0; n < 2048; n++) CHECK(out[2 * n] == -131071, "fft_s min %d", n);
  /* -131072 at bin 1024 reaches the stage-0 twiddle W(0): saturates there
   * (one), then x - t = 131071 fits and x + t = -131071 fits: 1 in total */
  memset(in, 0, sizeof(in));
  in[2048] = -131072;
  CHECK_EQ(gdb_ref_fft_s(in, 0, out), 1);
  /* DC 100 on all bins unscaled: z[0] = 204800 saturates */
  for (int b = 0; b < 2048; b++) {
    in[2 * b] = 100;
    in[2 * b + 1] = 0;
  }
  int cnt = gdb_ref_fft_s(in, 0, out);
  CHECK(cnt >= 1 && out[0] == 131071, "fft_s sat %d %d", cnt, out[0]);
  /* with the full scaling, z[0] = 100 exactly and the rest zero */
  CHECK_EQ(gdb_ref_fft_s(in, 0x7FF, out), 0);
  CHECK_EQ(out[0], 100);
  int nz = 0;
  for (int i = 2; i < 4096; i++) nz += out[i] != 0;
  CHECK_EQ(nz, 0);
}

/* ---------------------------------------------------------------------------
 * Fine delay rotation (fixed-point datapath, section 4.4)
 * ------------------------------------------------------------------------- */
static int signed_sub(int sub) { return sub < GDB_USER_K / 2 ? sub : sub - GDB_USER_K; }
static int natural_sub(int c) { return c < 0 ? c + GDB_USER_K : c; }

static void fdly_expect(int xi, int xq, int sub, int fdelay, int ei, int eq, int esat)
{
  int32_t zi, zq;
  int sat = -1;
  gdb_model_fdly(xi, xq, sub, fdelay, &zi, &zq, &sat);
  CHECK(zi == ei && zq == eq && sat == esat,
        "fdly (%d,%d) sub %d d %d = (%d,%d) sat %d, expected (%d,%d) sat %d", xi, xq, sub,
        fdelay, zi, zq, sat, ei, eq, esat);
}

static void test_fdly(void)
{
  /* zero delay passes every value */
  int zero_bad = 0;
  for (int sub = 0; sub < GDB_USER_K; sub++) {
    for (int n = 0; n < 64; n++) {
      int xi = n < 4 ? (n & 1 ? 131071 : -131071) : rrange(-131071, 131071);
      int xq = n < 4 ? (n & 2 ? 131071 : -131071) : rrange(-131071, 131071);
      int32_t zi, zq;
      int sat;
      gdb_model_fdly(xi, xq, sub, 0, &zi, &zq, &sat);
      if (zi != xi || zq != xq || sat != 0) zero_bad++;
    }
  }
  CHECK_EQ(zero_bad, 0);

  /* exact turns: c = -K/2 and d = 128 is a quarter turn, d = -256 a half */
  int half = natural_sub(-GDB_USER_K / 2);
  for (int n = 0; n < 32; n++) {
    int xi = rrange(-131071, 131071);
    int xq = rrange(-131071, 131071);
    fdly_expect(xi, xq, half, 128, -xq, xi, 0);
    fdly_expect(xi, xq, half, -256, -xi, -xq, 0);
  }

  /* eighth turns: -c d / (256 K) = +1/8 at c = -K/4, d = 128, and -1/8 at c = K/4 */
  int vi, vq;
  int eighth = (int)round(65536.0 * cos(PI / 4));
  gdb_model_fdly_factor(natural_sub(-GDB_USER_K / 4), 128, &vi, &vq);
  CHECK_EQ(vi, eighth);
  CHECK_EQ(vq, eighth);
  gdb_model_fdly_factor(GDB_USER_K / 4, 128, &vi, &vq);
  CHECK_EQ(vi, eighth);
  CHECK_EQ(vq, -eighth);
  fdly_expect(100000, 0, natural_sub(-GDB_USER_K / 4), 128,
              gdb_ref_rnd(100000LL * eighth, 16), gdb_ref_rnd(100000LL * eighth, 16), 0);
  fdly_expect(100000, 0, GDB_USER_K / 4, 128,
              gdb_ref_rnd(100000LL * eighth, 16), gdb_ref_rnd(-100000LL * eighth, 16), 0);

  /* one LSB of the fine table: p = 1 at K = 256 */
  if (GDB_USER_K == 256) {
    gdb_model_fdly_factor(natural_sub(-1), 1, &vi, &vq);
    CHECK_EQ(vi, 65536);
    CHECK_EQ(vq, (int)round(65536.0 * sin(2.0 * PI / 65536.0)));
  }

  /* accuracy against double precision. The factor is within 2 LSB of
   * 2^-16 (two table roundings and one product rounding), so a sample
   * below 2^14 in magnitude lands within 1 LSB of the exact rotation. */
  double factor_err = 0.0;
  double small_err = 0.0;
  double full_err = 0.0;
  for (int sub = 0; sub < GDB_USER_K; sub++) {
    int c = signed_sub(sub);
    for (int d = -256; d < 256; d++) {
      double turn = -2.0 * PI * c * d / (256.0 * GDB_USER_K);
      gdb_model_fdly_factor(sub, d, &vi, &vq);
      factor_err = fmax(factor_err, hypot(vi - 65536.0 * cos(turn), vq - 65536.0 * sin(turn)));
      for (int n = 0; n < 2; n++) {
        int limit = n ? 92681 : 11585;
        int xi = rrange(-limit, limit);
        int xq = rrange(-limit, limit);
        int32_t zi, zq;
        int sat;
        gdb_model_fdly(xi, xq, sub, d, &zi, &zq, &sat);
        double ri = xi * cos(turn) - xq * sin(turn);
        double rq = xi * sin(turn) + xq * cos(turn);
        double err = fmax(fabs(zi - ri), fabs(zq - rq));
        if (n)
          full_err = fmax(full_err, err);
        else
          small_err = fmax(small_err, err);
        CHECK(sat == 0, "fdly sub %d d %d saturated below full scale", sub, d);
      }
    }
  }
  CHECK(factor_err <= 2.0, "fdly factor error %.3f LSB", factor_err);
  CHECK(small_err <= 1.0, "fdly error %.3f LSB below 2^14", small_err);
  CHECK(full_err <= 0.5 + 92681.0 * sqrt(2.0) * 2.0 / 65536.0,
        "fdly error %.3f LSB below full scale", full_err);

  /* full scale: a 1/8 turn of (max, max) clamps one component */
  int full = 131071;
  int big = gdb_ref_rnd(2LL * full * eighth, 16);
  CHECK(big > full, "rotated full scale %d fits", big);
  fdly_expect(full, full, GDB_USER_K / 4, 128, full, 0, 1);
  fdly_expect(full, full, natural_sub(-GDB_USER_K / 4), 128, 0, full, 1);
  fdly_expect(-full, -full, GDB_USER_K / 4, 128, -full, 0, 1);
  fdly_expect(-131072, -131072, 0, 0, -full, -full, 2);
  fdly_expect(-131072, -131072, half, -256, full, full, 2);
  int32_t zi, zq;
  gdb_model_fdly(full, full, GDB_USER_K / 4, 128, &zi, &zq, NULL);
  CHECK_EQ(zi, full);
}

/* ---------------------------------------------------------------------------
 * 4. Tile model
 * ------------------------------------------------------------------------- */
static unsigned *tbl_user;
static unsigned *tbl_feed;

static int cmd(void *t, unsigned op, unsigned w1, unsigned w2, unsigned w3,
               unsigned w4, unsigned w5, unsigned w6, const unsigned *tbl,
               int len, int en)
{
  unsigned d[8] = {op, w1, w2, w3, w4, w5, w6, 0};
  return gdb_tile_cmd(t, d, tbl, len, en);
}

static int map_cmd(void *t, int bank, int slot, int sub, int bin, int gain,
                   int valid, int en)
{
  return cmd(t, 4, (unsigned)bank, (unsigned)slot, (unsigned)sub, (unsigned)bin,
             (unsigned)gain & 0xFFFF, (unsigned)valid, NULL, 0, en);
}

static unsigned wword(int i, int q) { return ((unsigned)q << 16) | ((unsigned)i & 0xFFFF); }

static void test_tile_impulse(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], casc[1152 * 4], feed[2048];
  static int unk[2048];
  int vi, vq;

  /* CHAIN field layout for position 0 of 1, tail ([9:8] = 2, [7:4] = 1);
   * the register table's reset value 0x12 disagrees (see report) */
  CHECK_EQ(gdb_tile_chain(t), 0x210);
  CHECK_EQ(gdb_tile_next_frame(t), 0);
  CHECK_EQ(gdb_tile_bank_valid(t), 3);
  /* user prototype: tap 0 only, 0.5 (65536 with 17 fraction bits) */
  for (int i = 0; i < 3072; i++) tbl_user[i] = i < 256 ? 65536u : 0u;
  tbl_user[300] = 0xFFFC0000u; /* bits above [17:0] ignored: coefficient 0 */
  CHECK_EQ(cmd(t, 2, 0, 0x1000, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_coef_user(t, 300), 0);
  CHECK_EQ(gdb_tile_coef_user(t, 5), 65536);
  /* feeder prototype: g[n] = 65536, g[1024 + n] = 32768 */
  for (int i = 0; i < 24576; i++)
    tbl_feed[i] = i < 1024 ? 65536u : (i < 2048 ? 32768u : 0u);
  CHECK_EQ(cmd(t, 2, 1, 0x2000, 0, 0, 0, 0, tbl_feed, 24576, 0), GDB_ST_OK);
  /* weights, bank 0: slot 0 w[0] = 0.5, slot 1 w[0] = 0.5 j */
  unsigned w[32];
  memset(w, 0, sizeof(w));
  w[0] = wword(16384, 0);
  w[16] = wword(0, 16384);
  CHECK_EQ(cmd(t, 3, 0, 0, 2, 0x4000, 0, 0, w, 32, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_cmd_detail(t), 2);
  /* maps: slot 0 -> sub 3, bin 0, gain 0.5 ; slot 1 -> sub 7, bin 1 */
  CHECK_EQ(map_cmd(t, 0, 0, 3, 0, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 1, 7, 1, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 0), 0);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 1), 1);
  unsigned long long mw;
  CHECK_EQ(gdb_tile_map_word(t, 0, 1, &mw), 0);
  CHECK_EQ(mw, (1ULL << 35) | (7ULL << 27) | (1ULL << 16) | 16384ULL);
  gdb_tile_write_reg(t, 0x040, 0);
  gdb_tile_write_reg(t, 0x044, 0);

  gdb_tile_start(t, 10);
  memset(raw, 0, sizeof(raw));
  raw[0] = 1000; /* element 0, sample 0, I */
  gdb_tile_step(t, raw);
  /* ingress: 1000 * 1.0 * 4 */
  gdb_tile_ingress_sample(t, 0, 0, &vi, &vq);
  CHECK(vi == 4000 && vq == 0, "ingress %d %d", vi, vq);
  /* filter: 65536 * 4000 / 2^17 = 2000 at branch 0 only */
  for (int r = 0; r < 256; r++) {
    gdb_tile_pfb_sample(t, 0, r, &vi, &vq);
    CHECK(vi == (r == 0 ? 2000 : 0) && vq == 0, "u[%d] = %d", r, vi);
  }
  /* FFT unscaled: every sub-channel 2000 */
  for (int k = 0; k < 256; k++) {
    gdb_tile_user_sub_sample(t, 0, k, &vi, &vq);
    CHECK(vi == 2000 && vq == 0, "X0[%d] = %d,%d", k, vi, vq);
    gdb_tile_user_sub_sample(t, 1, k, &vi, &vq);
    CHECK(vi == 0 && vq == 0, "X1[%d]", k);
  }
  /* beamformer: 2000 * 0.5 = 1000 ; slot 1: 1000 j */
  gdb_tile_local(t, beats, tags);
  CHECK(beats[0] == 1000 && beats[1] == 0 && beats[2] == 0 && beats[3] == 1000,
        "beat 0 = %d %d %d %d", beats[0], beats[1], beats[2], beats[3]);
  int nz = 0;
  for (int i = 4; i < 1152 * 4; i++) nz += beats[i] != 0;
  CHECK_EQ(nz, 0);
  /* tags: frame 10, step 0, beat number, bank 0 */
  CHECK_EQ(tags[0], 10);
  CHECK_EQ(tags[1], 0);
  CHECK_EQ((unsigned)tags[2 * 1151], 10u | (0x7Fu << 24)); /* 1151 = 0x47F */
  CHECK_EQ(tags[2 * 1151 + 1], 4);
  gdb_tile_cascade(t, NULL, casc);
  CHECK(memcmp(casc, beats, sizeof(casc)) == 0, "cascade = local");
  gdb_tile_feeder(t, feed, unk);
  /* switch: 1000 * 16384 / 2^18 = 62.5 -> 62 */
  gdb_tile_switch_bin(t, 0, &vi, &vq);
  CHECK(vi == 62 && vq == 0, "V[0] = %d %d", vi, vq);
  gdb_tile_switch_bin(t, 1, &vi, &vq);
  CHECK(vi == 0 && vq == 62, "V[1] = %d %d", vi, vq);
  /* inverse FFT vs double */
  double maxe = 0;
  int z0[4096];
  for (int n = 0; n < 2048; n++) {
    gdb_tile_ifft_sample(t, n, &z0[2 * n], &z0[2 * n + 1]);
    double ei = 62.0 - 62.0 * sin(2 * PI * n / 2048);
    double eq = 62.0 * cos(2 * PI * n / 2048);
    double e = fmax(fabs(ei - z0[2 * n]), fabs(eq - z0[2 * n + 1]));
    if (e > maxe) maxe = e;
  }
  CHECK(maxe <= 2.0, "ifft step 0 error %g", maxe);
  /* synthesis: f[n] = rnd(65536 z0[n] / 2^18) */
  for (int n = 0; n < 1024; n++)
    CHECK(feed[2 * n] == gdb_ref_rnd(65536LL * z0[2 * n], 18) &&
              feed[2 * n + 1] == gdb_ref_rnd(65536LL * z0[2 * n + 1], 18),
          "feed step 0 n %d", n);
  /* z0[0] = (62, 62) -> 15.5 -> 16 (tie to even) */
  CHECK(feed[0] == 16 && feed[1] == 16, "feed[0] = %d %d", feed[0], feed[1]);

  /* step 1: no input. Branch 128 sees the step-0 sample; after the odd-step
   * correction every sub-channel is again +2000 */
  memset(raw, 0, sizeof(raw));
  gdb_tile_step(t, raw);
  gdb_tile_pfb_sample(t, 0, 128, &vi, &vq);
  CHECK_EQ(vi, 2000);
  gdb_tile_pfb_sample(t, 0, 0, &vi, &vq);
  CHECK_EQ(vi, 0);
  for (int k = 0; k < 256; k++) {
    gdb_tile_user_sub_sample(t, 0, k, &vi, &vq);
    CHECK(vi == 2000 && vq == 0, "step1 X0[%d] = %d", k, vi);
  }
  gdb_tile_local(t, beats, tags);
  CHECK(beats[0] == 1000 && beats[3] == 1000, "step 1 beats");
  CHECK_EQ(tags[0], 10 | (1 << 16));
  gdb_tile_feeder(t, feed, unk);
  gdb_tile_switch_bin(t, 0, &vi, &vq);
  CHECK(vi == 62 && vq == 0, "V1[0] = %d %d", vi, vq);
  gdb_tile_switch_bin(t, 1, &vi, &vq); /* odd bin, odd step: negated */
  CHECK(vi == 0 && vq == -62, "V1[1] = %d %d", vi, vq);
  int z1[4096];
  for (int n = 0; n < 2048; n++) gdb_tile_ifft_sample(t, n, &z1[2 * n], &z1[2 * n + 1]);
  for (int n = 0; n < 1024; n++) {
    long long si = 65536LL * z1[2 * n] + 32768LL * z0[2 * (n + 1024)];
    long long sq = 65536LL * z1[2 * n + 1] + 32768LL * z0[2 * (n + 1024) + 1];
    CHECK(feed[2 * n] == gdb_ref_rnd(si, 18) && feed[2 * n + 1] == gdb_ref_rnd(sq, 18),
          "feed step 1 n %d", n);
  }
  /* step 2: the impulse has left the 2-block window of tap 0 */
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  nz = 0;
  for (int i = 0; i < 1152 * 4; i++) nz += beats[i] != 0;
  CHECK_EQ(nz, 0);
  gdb_tile_feeder(t, feed, unk);
  for (int n = 0; n < 1024; n++) {
    long long si = 32768LL * z1[2 * (n + 1024)];
    long long sq = 32768LL * z1[2 * (n + 1024) + 1];
    CHECK(feed[2 * n] == gdb_ref_rnd(si, 18) && feed[2 * n + 1] == gdb_ref_rnd(sq, 18),
          "feed step 2 n %d", n);
  }
  /* no saturation anywhere */
  for (int c = 0; c < GDB_NUM_COUNTERS; c++) CHECK(gdb_tile_counter(t, c) == 0, "cnt %d", c);
  CHECK_EQ(gdb_tile_next_frame(t), 11);

  /* delay 3 and gain j on element 5 at the next acquisition */
  gdb_tile_write_reg(t, 0x0C0 + 4 * 5, 3);
  gdb_tile_write_reg(t, 0x0C0 + 4 * 6, 65); /* ignored */
  gdb_tile_write_reg(t, 0x080 + 4 * 5, 0x40000000u);
  gdb_tile_write_reg(t, 0x070, 1); /* CAL_ADOPT NEXT, still enabled */
  CHECK_EQ(gdb_tile_cal_status(t), 0x100);
  gdb_tile_start(t, 0xFFFF);
  CHECK_EQ(gdb_tile_cal_status(t), 0x601);
  memset(raw, 0, sizeof(raw));
  raw[(5 * 128 + 0) * 2] = 1000;
  raw[(6 * 128 + 0) * 2] = 1000;
  gdb_tile_step(t, raw);
  gdb_tile_ingress_sample(t, 5, 0, &vi, &vq);
  CHECK(vi == 0 && vq == 0, "delayed 0");
  gdb_tile_ingress_sample(t, 5, 3, &vi, &vq);
  CHECK(vi == 0 && vq == 4000, "delayed 3: %d %d", vi, vq);
  gdb_tile_ingress_sample(t, 6, 0, &vi, &vq);
  CHECK(vi == 4000, "elem 6 undelayed %d", vi);
  gdb_tile_pfb_sample(t, 5, 3, &vi, &vq);
  CHECK(vi == 0 && vq == 2000, "u5[3] = %d %d", vi, vq);
  /* X5[k] = 2000 j exp(-j 2 pi 3 k / 256) */
  maxe = 0;
  for (int k = 0; k < 256; k++) {
    gdb_tile_user_sub_sample(t, 5, k, &vi, &vq);
    double a = -2 * PI * 3 * k / 256;
    double ei = -2000 * sin(a), eq = 2000 * cos(a);
    maxe = fmax(maxe, fmax(fabs(ei - vi), fabs(eq - vq)));
  }
  CHECK(maxe <= 3.0, "delayed impulse spectrum error %g", maxe);
  CHECK_EQ(gdb_tile_frame(t), 0xFFFF);
  gdb_tile_local(t, beats, tags);
  CHECK_EQ(tags[0], 0xFFFF);

  /* frame rolls after 256 steps; 16-bit frame field wraps */
  memset(raw, 0, sizeof(raw));
  for (int s = 1; s < 257; s++) gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_frame(t), 0x10000);
  CHECK_EQ(gdb_tile_step_num(t), 0);
  gdb_tile_local(t, beats, tags);
  CHECK_EQ(tags[0], 0);

  /* clip and ingress saturation: -8192 with unit gain -> -32768 -> clamp */
  gdb_tile_write_reg(t, 0x008, 4); /* CNT_CLEAR */
  memset(raw, 0, sizeof(raw));
  raw[(2 * 128 + 7) * 2] = -8192;     /* clip + gain saturation */
  raw[(2 * 128 + 8) * 2 + 1] = 8191;  /* clip, fits */
  raw[(3 * 128 + 9) * 2] = 0x3FFF;    /* raw 14-bit code of -1: no clip */
  raw[(4 * 128 + 9) * 2] = 8191;      /* lane 4 disabled: no clip, x = 0 */
  gdb_tile_write_reg(t, 0x048, 0xFFEF);
  gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_counter(t, 2), 2);
  CHECK_EQ(gdb_tile_counter(t, 3), 0);
  CHECK_EQ(gdb_tile_counter(t, 4), 0);
  CHECK_EQ(gdb_tile_counter(t, 16), 1);
  gdb_tile_ingress_sample(t, 2, 7, &vi, &vq);
  CHECK_EQ(vi, -32767);
  gdb_tile_ingress_sample(t, 3, 9, &vi, &vq);
  CHECK_EQ(vi, -4);
  gdb_tile_ingress_sample(t, 4, 9, &vi, &vq);
  CHECK_EQ(vi, 0);
  gdb_tile_free(t);
}

/* tone at sub-channel k0 on element 2, through FFT, beamformer, switch */
static void test_tile_tone(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2];
  const int k0 = 37; /* odd sub-channel: exercises the correction */
  /* user prototype: 12 taps, tap 0 only at 0.5 (boxcar of 256) */
  for (int i = 0; i < 3072; i++) tbl_user[i] = i < 256 ? 65536u : 0u;
  CHECK_EQ(cmd(t, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  unsigned w[16 * 4];
  memset(w, 0, sizeof(w));
  w[0 * 16 + 2] = wword(32767, 0);  /* slot 10: element 2, ~1.0 */
  w[1 * 16 + 2] = wword(0, -32768); /* slot 11: element 2, -1.0 j */
  CHECK_EQ(cmd(t, 3, 1, 10, 2, 0, 0, 0, w, 32, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 1, 10, k0, 100, 32767, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 1, 11, k0 + 1, 101, 32767, 1, 0), GDB_ST_OK);
  CHECK_EQ(cmd(t, 5, 1, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_active_bank(t), 1);
  /* default FFT_A_SCALE 0xFF: X[k0] = 256 * A'/2 / 256 = A'/2 = 8000 */
  gdb_tile_start(t, 3);
  for (int m = 0; m < 6; m++) {
    for (int s = 0; s < 128; s++) {
      long long n = 128LL * m + s;
      double a = 2 * PI * (double)((n * k0) % 256) / 256;
      raw[(2 * 128 + s) * 2] = (int)lround(4000 * cos(a));
      raw[(2 * 128 + s) * 2 + 1] = (int)lround(4000 * sin(a));
    }
    gdb_tile_step(t, raw);
    if (m == 0) continue;
    int vi, vq;
    gdb_tile_user_sub_sample(t, 2, k0, &vi, &vq);
    CHECK(abs(vi - 8000) <= 4 && abs(vq) <= 4, "tone step %d X[k0] = %d %d", m, vi, vq);
    int mx = 0;
    for (int k = 0; k < 256; k++) {
      if (k == k0) continue;
      gdb_tile_user_sub_sample(t, 2, k, &vi, &vq);
      if (abs(vi) > mx) mx = abs(vi);
      if (abs(vq) > mx) mx = abs(vq);
    }
    CHECK(mx <= 3, "tone step %d leakage %d", m, mx);
    gdb_tile_local(t, beats, tags);
    /* slot 10 (beat 5 pipe 0): 8000 * 32767/32768 ; slot 11 sees bin k0+1 ~ 0 */
    CHECK(abs(beats[20] - 8000) <= 5 && abs(beats[21]) <= 5, "tone beat %d %d",
          beats[20], beats[21]);
    CHECK(abs(beats[22]) <= 5 && abs(beats[23]) <= 5, "tone beat odd");
    CHECK_EQ((tags[2 * 5 + 1] >> 3) & 1, 1);
    /* switch bin 100 (even) : v = c * 32767 / 2^18 ~ 1000, no negation */
    int fe[2048];
    gdb_tile_feeder(t, fe, NULL);
    gdb_tile_switch_bin(t, 100, &vi, &vq);
    CHECK(abs(vi - 1000) <= 2 && abs(vq) <= 2, "V[100] = %d %d", vi, vq);
    gdb_tile_switch_bin(t, 101, &vi, &vq);
    CHECK(abs(vi) <= 2 && abs(vq) <= 2, "V[101]");
  }
  gdb_tile_free(t);
}

static void test_tile_cmd_ecc(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], casc[1152 * 4], up[1152 * 4];
  static int feed[2048], unk[2048];
  unsigned w[16 * 16];

  /* opcodes and fields */
  CHECK_EQ(cmd(t, 0, 0, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_OPCODE);
  CHECK_EQ(cmd(t, 9, 0, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_OPCODE);
  CHECK_EQ(cmd(t, 0x101, 0, 1, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(cmd(t, 6, 0, 0, 1, 0x100, 0, 0, NULL, 0, 0), GDB_ST_UNSUPPORTED);
  CHECK_EQ(cmd(t, 7, 0x100, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_UNSUPPORTED);
  CHECK_EQ(cmd(t, 7, 0x100, 2, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(cmd(t, 8, 10, 11, 1, 0x100, 0, 0, NULL, 0, 0), GDB_ST_UNSUPPORTED);
  CHECK_EQ(cmd(t, 8, 10, 11, 0x100, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(gdb_tile_counter(t, 38), 8);
  /* chain */
  CHECK_EQ(cmd(t, 1, 0, 1, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD); /* must be tail */
  CHECK_EQ(cmd(t, 1, 0, 0, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD); /* length 0 */
  CHECK_EQ(cmd(t, 1, 3, 3, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD); /* pos >= len */
  CHECK_EQ(cmd(t, 1, 1, 3, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD); /* mid role */
  CHECK_EQ(cmd(t, 1, 1, 3, 1, 0, 0, 0, NULL, 0, 1), GDB_ST_ENABLED);
  gdb_tile_write_reg(t, 0x03C, 161);
  CHECK_EQ(cmd(t, 1, 2, 3, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_BAD_FIELD); /* 322 > 320 */
  gdb_tile_write_reg(t, 0x03C, 160);
  CHECK_EQ(cmd(t, 1, 2, 3, 2, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_chain(t), 2 | (3 << 4) | (2 << 8) | (320 << 16));
  CHECK_EQ(cmd(t, 1, 1, 3, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK); /* mid, 160 */
  CHECK_EQ(gdb_tile_chain(t), 1 | (3 << 4) | (1 << 8) | (160 << 16));
  /* pfb load */
  CHECK_EQ(cmd(t, 2, 0, 0x1008, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(cmd(t, 2, 0, 0x1000, 0, 0, 0, 0, tbl_user, 3072, 1), GDB_ST_ENABLED);
  for (int i = 0; i < 3072; i++) tbl_user[i] = (unsigned)i;
  CHECK_EQ(cmd(t, 2, 0, 0x1000, 0, 0, 0, 0, tbl_user, 100, 0), GDB_ST_BUS_ERROR);
  CHECK_EQ(gdb_tile_coef_user(t, 99), 99);
  CHECK_EQ(gdb_tile_coef_user(t, 100), 0);
  for (int i = 0; i < 3072; i++) tbl_user[i] = i < 256 ? 65536u : 0u;
  CHECK_EQ(cmd(t, 2, 0, 0x1000, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  gdb_tile_write_reg(t, 0x008, 4);

  /* wload ranges and bus errors */
  for (int s = 0; s < 16; s++)
    for (int e = 0; e < 16; e++) w[s * 16 + e] = wword(e == 0 ? 16384 : 0, 0);
  CHECK_EQ(cmd(t, 3, 0, 2300, 5, 0, 0, 0, w, 256, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(cmd(t, 3, 0, 0, 0, 0, 0, 0, w, 256, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(cmd(t, 3, 0, 0, 1, 8, 0, 0, w, 256, 0), GDB_ST_BAD_FIELD); /* align */
  CHECK_EQ(cmd(t, 3, 0, 0, 4, 0, 0, 0, w, 64, 1), GDB_ST_BANK_BUSY);  /* active */
  CHECK_EQ(cmd(t, 3, 1, 0, 4, 0, 0, 0, w, 64, 1), GDB_ST_OK);         /* standby */
  CHECK_EQ(cmd(t, 3, 1, 4, 10, 0, 0, 0, w, 16 * 3 + 5, 0), GDB_ST_BUS_ERROR);
  CHECK_EQ(gdb_tile_cmd_detail(t), 3);
  CHECK_EQ(gdb_tile_bank_valid(t), 1);
  CHECK_EQ(cmd(t, 5, 1, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BANK_INVALID);
  CHECK_EQ(cmd(t, 5, 0, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_BANK_ACTIVE);
  CHECK_EQ(cmd(t, 5, 1, 0, 0, 0, 0, 0, NULL, 0, 1), GDB_ST_BANK_INVALID);
  CHECK_EQ(cmd(t, 3, 1, 4, 9, 0, 0, 0, w, 256, 0), GDB_ST_OK); /* short of 13 */
  CHECK_EQ(gdb_tile_bank_valid(t), 1);
  CHECK_EQ(cmd(t, 3, 1, 3, 11, 0, 0, 0, w, 256, 0), GDB_ST_OK); /* covers 4..13 */
  CHECK_EQ(gdb_tile_bank_valid(t), 3);
  CHECK_EQ(gdb_tile_counter(t, 38), 7);

  /* maps and bin ownership (bank 0) */
  CHECK_EQ(map_cmd(t, 0, 2304, 0, 0, 0, 1, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 2048, 0, 1, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 0, 0, 2, 0), GDB_ST_BAD_FIELD);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 5, 0, 1, 1), GDB_ST_BANK_BUSY);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 5, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 2, 0, 5, 16384, 1, 0), GDB_ST_BIN_OWNED);
  CHECK_EQ(gdb_tile_cmd_detail(t), 0);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 5, 16384, 1, 0), GDB_ST_OK); /* same bin again */
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 5), 0);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 9, 16384, 1, 0), GDB_ST_OK); /* move: frees 5 */
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 5), -1);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 9), 0);
  CHECK_EQ(map_cmd(t, 0, 2, 0, 5, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 2, 0, 5, 16384, 0, 0), GDB_ST_OK); /* invalidate */
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 5), -1);
  CHECK_EQ(map_cmd(t, 1, 2, 0, 9, 16384, 1, 0), GDB_ST_OK); /* other bank */
  CHECK_EQ(map_cmd(t, 0, 2300, 0, 9, 16384, 1, 0), GDB_ST_OK); /* monitor */
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 9), 0);
  CHECK_EQ(map_cmd(t, 0, 2, 1, 5, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 4, 1, 6, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_counter(t, 38), 12);

  /* ECC injection: single flip of a weight word -> corrected */
  gdb_tile_write_reg(t, 0x04C, (1u << 20) | (1u << 16) | 3u);
  CHECK_EQ(cmd(t, 3, 0, 0, 16, 0, 0, 0, w, 256, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_wgt_code(t, 0, 1, 0), gdb_ref_secded_encode(16384, 32));
  CHECK_EQ(gdb_tile_wgt_code(t, 0, 0, 0), gdb_ref_secded_encode(16384, 32) ^ 8ULL);
  CHECK_EQ(gdb_tile_wgt_code(t, 0, 0, 1), 0);
  CHECK_EQ(gdb_tile_reg_ecc_inject(t), (1u << 16) | 3u);
  /* double flip of map slot 4 -> uncorrectable each step */
  gdb_tile_write_reg(t, 0x04C, (1u << 21) | (3u << 16) | (40u << 8) | 7u);
  CHECK_EQ(map_cmd(t, 0, 4, 1, 6, 16384, 1, 0), GDB_ST_OK);
  unsigned long long mw;
  CHECK_EQ(gdb_tile_map_word(t, 0, 4, &mw), 2);
  /* single flip of the map word of slot 2 -> corrected */
  gdb_tile_write_reg(t, 0x04C, (1u << 21) | (1u << 16) | 42u);
  CHECK_EQ(map_cmd(t, 0, 2, 1, 5, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_map_word(t, 0, 2, &mw), 1);
  /* double flip of the shadow of slot 8 -> next map of slot 8 refused */
  gdb_tile_write_reg(t, 0x04C, (1u << 22) | (3u << 16) | (1u << 8) | 0u);
  CHECK_EQ(map_cmd(t, 0, 8, 0, 20, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 20), 8);
  CHECK_EQ(map_cmd(t, 0, 8, 0, 21, 16384, 1, 0), GDB_ST_SHADOW_ECC);
  CHECK_EQ(gdb_tile_counter(t, 43), 1);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 20), 8);
  /* single flip of the shadow of slot 12 -> corrected on the next map */
  gdb_tile_write_reg(t, 0x04C, (1u << 22) | (1u << 16) | 38u);
  CHECK_EQ(map_cmd(t, 0, 12, 0, 30, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 12, 0, 31, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_counter(t, 42), 1);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 30), -1);
  CHECK_EQ(gdb_tile_bin_owner(t, 0, 31), 12);
  CHECK_EQ(gdb_tile_counter(t, 38), 13);
  /* shadow rebuilt from the map word, and left when both are uncorrectable */
  gdb_tile_write_reg(t, 0x04C, (1u << 22) | (3u << 16) | (20u << 8) | 4u);
  CHECK_EQ(map_cmd(t, 1, 100, 0, 40, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_shadow_rebuild(t, 1, 101), 0);
  CHECK_EQ(gdb_tile_shadow_rebuild(t, 1, 100), 1);
  CHECK_EQ(gdb_tile_shadow_rebuild(t, 1, 100), 0);
  CHECK_EQ(map_cmd(t, 1, 100, 0, 40, 16384, 0, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_bin_owner(t, 1, 40), -1);
  gdb_tile_write_reg(t, 0x04C, (3u << 21) | (3u << 16) | (20u << 8) | 4u);
  CHECK_EQ(map_cmd(t, 1, 102, 0, 41, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_shadow_rebuild(t, 1, 102), 0);
  CHECK_EQ(map_cmd(t, 1, 102, 0, 41, 16384, 0, 0), GDB_ST_SHADOW_ECC);
  CHECK_EQ(gdb_tile_bin_owner(t, 1, 41), 102);
  CHECK_EQ(gdb_tile_counter(t, 38), 14);

  /* run: tile is mid of 3 (position 1). Impulse on element 0 -> X0 = 2000 */
  gdb_tile_write_reg(t, 0x040, 0);
  gdb_tile_write_reg(t, 0x008, 4);
  gdb_tile_start(t, 0);
  memset(raw, 0, sizeof(raw));
  raw[0] = 1000;
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  /* slot 0: w0 = 0.5 (corrected) -> 1000 ; slot 2: 1000 ; slot 4: DED -> 0 */
  CHECK(beats[0] == 1000 && beats[4] == 1000 && beats[8] == 0, "ecc beats %d %d %d",
        beats[0], beats[4], beats[8]);
  CHECK_EQ(gdb_tile_counter(t, 22), 1);
  CHECK_EQ(gdb_tile_counter(t, 24), 1);
  CHECK_EQ(gdb_tile_counter(t, 25), 1);
  /* cascade: upstream added, 24-bit saturation, upstream used at position 1 */
  memset(up, 0, sizeof(up));
  up[0] = 8388000;
  up[1] = -8388607;
  up[4] = -2000;
  gdb_tile_cascade(t, up, casc);
  CHECK(casc[0] == 8388607 && casc[1] == -8388607 && casc[4] == -1000,
        "cascade %d %d %d", casc[0], casc[1], casc[4]);
  CHECK_EQ(gdb_tile_counter(t, 26), 1);
  /* a mid drives no feeder */
  gdb_tile_feeder(t, feed, unk);
  int nz = 0;
  for (int i = 0; i < 2048; i++) nz += feed[i] != 0;
  CHECK_EQ(nz, 0);

  /* as a single tail: the bin of a slot whose map word has a double-bit
   * error reads zero while the error stands */
  gdb_tile_reset(t);
  CHECK_EQ(cmd(t, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  CHECK_EQ(cmd(t, 3, 0, 0, 16, 0, 0, 0, w, 256, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 0, 0, 0, 16384, 1, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t, 0, 1, 0, 3, 16384, 1, 0), GDB_ST_OK);
  gdb_tile_write_reg(t, 0x040, 0);
  gdb_tile_start(t, 0);
  memset(raw, 0, sizeof(raw));
  raw[0] = 1000;
  int vi, vq, vi3, vq3;
  gdb_tile_step(t, raw);
  gdb_tile_feeder(t, feed, unk);
  gdb_tile_switch_bin(t, 3, &vi3, &vq3);
  CHECK(vi3 != 0 || vq3 != 0, "V[3] before the error %d %d", vi3, vq3);
  CHECK_EQ(unk[3], 0);
  gdb_tile_write_reg(t, 0x04C, (1u << 21) | (3u << 16) | (1u << 8) | 0u);
  CHECK_EQ(map_cmd(t, 0, 1, 0, 3, 16384, 1, 0), GDB_ST_OK);
  for (int s = 0; s < 3; s++) {
    gdb_tile_step(t, raw);
    gdb_tile_feeder(t, feed, unk);
    CHECK_EQ(unk[3], 1);
    CHECK_EQ(unk[0], 0);
    nz = 0;
    for (int b = 0; b < 2048; b++) nz += unk[b];
    CHECK_EQ(nz, 1);
    gdb_tile_switch_bin(t, 3, &vi, &vq);
    CHECK(vi == 0 && vq == 0, "V[3] with the error %d %d", vi, vq);
  }
  /* rewrite the map: the bin is written again */
  CHECK_EQ(map_cmd(t, 0, 1, 0, 3, 16384, 1, 0), GDB_ST_OK);
  gdb_tile_step(t, raw);
  gdb_tile_feeder(t, feed, unk);
  CHECK_EQ(unk[3], 0);
  gdb_tile_switch_bin(t, 3, &vi, &vq);
  CHECK(vi != 0 || vq != 0, "V[3] after the rewrite %d %d", vi, vq);
  gdb_tile_free(t);
}

/* saturation in the analysis filter and synthesis output through the tile */
static void test_tile_sat(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  static int feed[2048];
  /* h: all 12 taps at max -> sum of 12 * 131071 * 32764 >> 17 > 18 bits */
  for (int i = 0; i < 3072; i++) tbl_user[i] = 131071u;
  CHECK_EQ(cmd(t, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  gdb_tile_start(t, 0);
  for (int i = 0; i < 16 * 128; i++) {
    raw[2 * i] = 8191;
    raw[2 * i + 1] = 0;
  }
  gdb_tile_step(t, raw);
  /* step 0: branches r < 128 read 1 sample each (t = 0): 131071 * 32764 >> 17
   * = 32763.75 -> 32764, no saturation. Every sample clips on I. */
  CHECK_EQ(gdb_tile_counter(t, 19), 0);
  CHECK_EQ(gdb_tile_counter(t, 0), 128);
  for (int m = 1; m < 24; m++) gdb_tile_step(t, raw);
  /* steady state: 12 taps: 393171 -> clamps on I of all 256 branches */
  int vi, vq;
  gdb_tile_pfb_sample(t, 7, 200, &vi, &vq);
  CHECK(vi == 131071 && vq == 0, "pfb sat %d", vi);
  CHECK(gdb_tile_counter(t, 19) > 0, "pfb sat counted");
  /* feeder saturation: g at max, DC into bin 0 */
  void *t2 = gdb_tile_new();
  for (int i = 0; i < 24576; i++) tbl_feed[i] = 131071u;
  CHECK_EQ(cmd(t2, 2, 1, 0, 0, 0, 0, 0, tbl_feed, 24576, 0), GDB_ST_OK);
  for (int i = 0; i < 3072; i++) tbl_user[i] = i < 256 ? 65536u : 0u;
  CHECK_EQ(cmd(t2, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  unsigned w[16];
  memset(w, 0, sizeof(w));
  w[0] = wword(32767, 0);
  CHECK_EQ(cmd(t2, 3, 0, 0, 1, 0, 0, 0, w, 16, 0), GDB_ST_OK);
  CHECK_EQ(map_cmd(t2, 0, 0, 0, 0, 32767, 1, 0), GDB_ST_OK);
  gdb_tile_write_reg(t2, 0x040, 0);
  gdb_tile_write_reg(t2, 0x044, 0);
  gdb_tile_start(t2, 0);
  memset(raw, 0, sizeof(raw));
  for (int s = 0; s < 128; s++) raw[2 * s] = 4000;
  gdb_tile_step(t2, raw);
  gdb_tile_feeder(t2, feed, NULL);
  /* u[r<128] = 8000, X0[0] = 1024000 -> sat 131071 (FFT counter > 0)
   * z = 131071*32767/32768 >> 3 ~ 16383 per bin; f = 131071*16383 >> 18 = 8191 */
  CHECK(gdb_tile_counter(t2, 20) > 0, "fft_a sat");
  gdb_tile_switch_bin(t2, 0, &vi, &vq);
  CHECK(vi == 16383 && vq == 0, "V[0] = %d", vi);
  CHECK(feed[0] == 8191, "feed %d", feed[0]);
  /* step m sums m + 1 transforms of 16383 with 131071: 8191.47 each;
   * four fit (32765.9 -> 32766), the fifth (step 4) clamps on I */
  for (int m = 1; m < 4; m++) {
    gdb_tile_step(t2, raw);
    gdb_tile_feeder(t2, feed, NULL);
  }
  CHECK_EQ(gdb_tile_counter(t2, 36), 0);
  CHECK_EQ(feed[0], 32766);
  gdb_tile_step(t2, raw);
  gdb_tile_feeder(t2, feed, NULL);
  CHECK_EQ(feed[0], 32767);
  CHECK_EQ(gdb_tile_counter(t2, 36), 1024);
  CHECK(gdb_tile_counter(t2, 36) > 0, "synthesis sat counted");
  for (int n = 0; n < 2048; n++) CHECK(feed[n] >= -32767 && feed[n] <= 32767, "feed range");
  gdb_tile_free(t);
  gdb_tile_free(t2);
}

/* A disable and the next start leave no trace in a tail's output (datasheet,
 * section 2.2): a tile run for 10 steps, disabled and started again matches a
 * fresh tile with the same tables, beat for beat and sample for sample. A
 * third tile that is not restarted differs, so the input does leave a trace. */
static void restart_setup(void *t)
{
  static unsigned w[64 * 16];
  CHECK_EQ(cmd(t, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);
  CHECK_EQ(cmd(t, 2, 1, 0, 0, 0, 0, 0, tbl_feed, 24576, 0), GDB_ST_OK);
  for (int i = 0; i < 64 * 16; i++) w[i] = wword(rrange(-20000, 20000), rrange(-20000, 20000));
  CHECK_EQ(cmd(t, 3, 0, 0, 64, 0x4000, 0, 0, w, 64 * 16, 0), GDB_ST_OK);
  for (int s = 0; s < 64; s++)
    CHECK_EQ(map_cmd(t, 0, s, (s * 7) % 256, s * 3, 20000 - 300 * s, 1, 0), GDB_ST_OK);
}

static void test_tile_restart(void)
{
  void *t[3];
  static int raw[16 * 128 * 2];
  static int beats[3][1152 * 4], tags[3][1152 * 2], feed[3][2048];
  unsigned long long saved = rng_state;
  int diff_control = 0;

  for (int i = 0; i < 3072; i++) tbl_user[i] = (unsigned)rrange(-30000, 30000) & 0x3FFFFu;
  for (int i = 0; i < 24576; i++) tbl_feed[i] = (unsigned)rrange(-30000, 30000) & 0x3FFFFu;
  for (int k = 0; k < 3; k++) {
    t[k] = gdb_tile_new();
    rng_state = saved;
    restart_setup(t[k]);
  }

  /* tiles 0 and 2 run ten steps, tile 0 is disabled and started again */
  gdb_tile_start(t[0], 0);
  gdb_tile_start(t[2], 0);
  for (int m = 0; m < 10; m++) {
    for (int i = 0; i < 16 * 128 * 2; i++) raw[i] = rrange(-3000, 3000);
    gdb_tile_step(t[0], raw);
    gdb_tile_step(t[2], raw);
  }
  gdb_tile_disable(t[0]);
  CHECK_EQ(gdb_tile_next_frame(t[0]), 1);
  gdb_tile_start(t[0], gdb_tile_next_frame(t[0]));
  gdb_tile_start(t[1], 1);

  for (int m = 0; m < 30; m++) {
    for (int i = 0; i < 16 * 128 * 2; i++) raw[i] = rrange(-3000, 3000);
    for (int k = 0; k < 3; k++) {
      gdb_tile_step(t[k], raw);
      gdb_tile_local(t[k], beats[k], tags[k]);
      gdb_tile_feeder(t[k], feed[k], NULL);
    }
    CHECK_EQ(gdb_tile_frame(t[0]), gdb_tile_frame(t[1]));
    CHECK_EQ(gdb_tile_step_num(t[0]), m);
    CHECK(memcmp(beats[0], beats[1], sizeof(beats[0])) == 0, "restart step %d: local beats", m);
    CHECK(memcmp(tags[0], tags[1], sizeof(tags[0])) == 0, "restart step %d: tags", m);
    CHECK(memcmp(feed[0], feed[1], sizeof(feed[0])) == 0, "restart step %d: feeder", m);
    if (memcmp(feed[0], feed[2], sizeof(feed[0])) != 0) diff_control++;
  }
  CHECK(diff_control >= 20, "tile without restart differs in %d of 30 feeder steps", diff_control);
  for (int k = 0; k < 3; k++) gdb_tile_free(t[k]);
}

/* ---------------------------------------------------------------------------
 * Calibration adoption and fine delay through the tile
 * ------------------------------------------------------------------------- */
#define REG_CTRL       0x008
#define REG_IRQ_STATUS 0x020
#define REG_PRESET     0x02C
#define REG_CAL_FRAME  0x06C
#define REG_CAL_ADOPT  0x070
#define REG_GAIN(e)    (0x080 + 4 * (e))
#define REG_DELAY(e)   (0x0C0 + 4 * (e))
#define REG_FDELAY(e)  (0x1C0 + 4 * (e))

#define CAL_PENDING   (1u << 8)
#define CAL_SET       (1u << 9)
#define CAL_IN_FLIGHT (1u << 10)

static int cal_tag_set(const int *tags, int beat)
{
  return (tags[2 * beat + 1] >> GDB_TAG_HI_CAL) & 1;
}

/* Z of every element and sub-channel against the rotation of X, and the
 * saturations of the step */
static long long cal_check_rotation(void *t, const int *fdelay, const char *what)
{
  long long sats = 0;
  int bad = 0;
  for (int e = 0; e < GDB_NE; e++) {
    for (int k = 0; k < GDB_USER_K; k++) {
      int xi, xq, zi, zq, sat;
      int32_t ei, eq;
      gdb_tile_fft_sub_sample(t, e, k, &xi, &xq);
      gdb_tile_user_sub_sample(t, e, k, &zi, &zq);
      gdb_model_fdly(xi, xq, k, fdelay[e], &ei, &eq, &sat);
      if (zi != ei || zq != eq) bad++;
      sats += sat;
    }
  }
  CHECK(bad == 0, "%s: %d sub-channel samples not rotated by their fine delay", what, bad);
  return sats;
}

static int sext14(int v) { return ((v & 0x3FFF) ^ 0x2000) - 0x2000; }

static void cal_random_step(void *t, int *raw, int amp)
{
  for (int i = 0; i < GDB_NE * GDB_USER_M * 2; i++) raw[i] = rrange(-amp, amp) & 0x3FFF;
  gdb_tile_step(t, raw);
}

static void cal_run_to(void *t, int *raw, unsigned frame, int step)
{
  for (int guard = 0; guard < 1200; guard++) {
    if (gdb_tile_frame(t) == frame && gdb_tile_step_num(t) == step) return;
    cal_random_step(t, raw, 100);
  }
  CHECK(0, "tile never reached frame %u step %d", frame, step);
}

static void test_tile_cal(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2];
  int fd_a[GDB_NE], fd_b[GDB_NE], fd_zero[GDB_NE];
  int gi, gq, dl, fd;

  /* reset state */
  CHECK_EQ(gdb_tile_cal_status(t), 0);
  for (int e = 0; e < GDB_NE; e++) {
    gdb_tile_cal_active(t, e, &gi, &gq, &dl, &fd);
    CHECK(gi == 0x4000 && gq == 0 && dl == 0 && fd == 0, "reset calibration of element %d", e);
    fd_zero[e] = 0;
    fd_a[e] = e * 34 - 256;
    fd_b[e] = 255 - e * 29;
  }

  /* adopted at once while disabled, never in flight */
  for (int e = 0; e < GDB_NE; e++)
    gdb_tile_write_reg(t, REG_FDELAY(e), 0xFFFFFE00u | ((unsigned)fd_a[e] & 0x1FFu));
  gdb_tile_write_reg(t, REG_GAIN(2), 0x00002000u);
  gdb_tile_write_reg(t, REG_DELAY(2), 5);
  gdb_tile_cal_active(t, 2, &gi, &gq, &dl, &fd);
  CHECK(gi == 0x4000 && dl == 0 && fd == 0, "standby written, active unchanged");
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_OK);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_DONE);
  gdb_tile_write_reg(t, REG_IRQ_STATUS, GDB_IRQ_CAL_DONE);
  CHECK_EQ(gdb_tile_irq(t), 0);
  gdb_tile_cal_active(t, 2, &gi, &gq, &dl, &fd);
  CHECK(gi == 0x2000 && gq == 0 && dl == 5 && fd == fd_a[2], "adopted element 2: %d %d %d %d",
        gi, gq, dl, fd);
  gdb_tile_write_reg(t, REG_GAIN(2), 0x00004000u);
  gdb_tile_write_reg(t, REG_DELAY(2), 0);

  /* prototype tap 0 only, so the FFT sees the input of the step */
  for (int i = 0; i < 3072; i++) tbl_user[i] = i < 256 ? 65536u : 0u;
  CHECK_EQ(cmd(t, 2, 0, 0, 0, 0, 0, 0, tbl_user, 3072, 0), GDB_ST_OK);

  /* the set bit and the fine delays of set 1 from the first step */
  gdb_tile_start(t, 10);
  cal_random_step(t, raw, 4000);
  gdb_tile_local(t, beats, tags);
  CHECK(cal_tag_set(tags, 0) == 1 && cal_tag_set(tags, 1151) == 1, "set bit of set 1");
  CHECK_EQ(gdb_tile_cal_set(t), 1);
  long long sats = cal_check_rotation(t, fd_a, "set 1");
  CHECK_EQ(sats, 0);
  CHECK_EQ(gdb_tile_counter(t, 46), 0);

  /* fine delay saturations: full-scale FFT outputs turned off the axes */
  gdb_tile_write_reg(t, 0x040, 0);
  cal_random_step(t, raw, 8191);
  sats = cal_check_rotation(t, fd_a, "unscaled FFT");
  CHECK(sats > 0, "no fine delay saturation at full scale");
  CHECK_EQ(gdb_tile_counter(t, 46), sats);
  gdb_tile_write_reg(t, 0x040, (1u << GDB_FFT_A_STAGES) - 1u);

  /* named frame: late at the write for F - N <= 0 */
  cal_run_to(t, raw, 10, 5);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 10);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_LATE);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 9);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_LATE);

  /* pending for frame 12, a second write refused, standby copied at the start */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 12);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_PENDING);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_CAL_BUSY);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);
  for (int e = 0; e < GDB_NE; e++) gdb_tile_write_reg(t, REG_FDELAY(e), (unsigned)fd_b[e]);
  gdb_tile_write_reg(t, REG_GAIN(3), 0x00002000u);
  gdb_tile_write_reg(t, REG_DELAY(3), 2);
  cal_run_to(t, raw, 11, 255);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_CAL_BUSY);
  gdb_tile_local(t, beats, tags);
  CHECK_EQ(cal_tag_set(tags, 0), 1);
  cal_check_rotation(t, fd_a, "frame 11 step 255");
  int old_in[2][2];
  for (int s = 0; s < 2; s++) {
    int vi, vq;
    gdb_tile_ingress_sample(t, 3, 126 + s, &vi, &vq);
    CHECK(vi == 4 * sext14(raw[(3 * 128 + 126 + s) * 2]) &&
              vq == 4 * sext14(raw[(3 * 128 + 126 + s) * 2 + 1]),
          "old gain and delay at frame 11 step 255");
    old_in[s][0] = sext14(raw[(3 * 128 + 126 + s) * 2]);
    old_in[s][1] = sext14(raw[(3 * 128 + 126 + s) * 2 + 1]);
  }
  cal_random_step(t, raw, 4000);
  CHECK_EQ(gdb_tile_frame(t), 12);
  int ingress_bad = 0;
  for (int s = 0; s < 128; s++) {
    int vi, vq;
    int xi = s < 2 ? old_in[s][0] : sext14(raw[(3 * 128 + s - 2) * 2]);
    int xq = s < 2 ? old_in[s][1] : sext14(raw[(3 * 128 + s - 2) * 2 + 1]);
    gdb_tile_ingress_sample(t, 3, s, &vi, &vq);
    if (vi != 2 * xi || vq != 2 * xq) ingress_bad++;
  }
  CHECK(ingress_bad == 0, "%d samples without the new gain and delay from sample 0",
        ingress_bad);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_OK);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR | GDB_IRQ_CAL_DONE);
  gdb_tile_local(t, beats, tags);
  CHECK(cal_tag_set(tags, 0) == 0 && cal_tag_set(tags, 1151) == 0, "set bit of set 0");
  cal_check_rotation(t, fd_b, "frame 12 step 0");

  /* NEXT: adopted at the next frame start */
  cal_run_to(t, raw, 12, 7);
  for (int e = 0; e < GDB_NE; e++) gdb_tile_write_reg(t, REG_FDELAY(e), (unsigned)fd_a[e]);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | GDB_ST_PENDING);
  cal_run_to(t, raw, 13, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_OK);
  cal_check_rotation(t, fd_a, "NEXT at frame 13");

  /* a frame start that takes FRAME_PRESET cancels */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 20);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  gdb_tile_write_reg(t, REG_PRESET, 20);
  gdb_tile_write_reg(t, REG_CTRL, 2);
  cal_run_to(t, raw, 20, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);

  /* the model behind the chip: frame 21 has started on the chip */
  cal_run_to(t, raw, 20, 255);
  gdb_tile_write_reg_at(t, REG_CAL_ADOPT, 1, 1, 21);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_PENDING);
  gdb_tile_write_reg_at(t, REG_CAL_ADOPT, 1, 1, 25);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_CAL_BUSY);
  cal_random_step(t, raw, 100);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_CAL_BUSY);
  cal_run_to(t, raw, 22, 0);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_OK);
  gdb_tile_write_reg_at(t, REG_CAL_FRAME, 22, 1, 22);
  gdb_tile_write_reg_at(t, REG_CAL_ADOPT, 0, 1, 22);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_LATE);

  /* clearing ENABLE cancels, in flight from an adoption at the start */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 30);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | GDB_ST_PENDING);
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);

  /* enabled before the acquisition: judged at its first frame start */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 5);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | GDB_ST_PENDING);
  gdb_tile_start(t, 7);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_LATE);
  gdb_tile_disable(t);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 7);
  for (int e = 0; e < GDB_NE; e++) gdb_tile_write_reg(t, REG_FDELAY(e), 0);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  gdb_tile_start(t, 7);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_IN_FLIGHT | CAL_SET | GDB_ST_OK);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_IN_FLIGHT | CAL_SET | GDB_ST_CAL_BUSY);
  cal_random_step(t, raw, 4000);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_CAL_BUSY);
  cal_check_rotation(t, fd_zero, "zero fine delays");
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_CAL_BUSY);
  gdb_tile_free(t);

  /* cascade: a paired beat of the other set is degraded, once per step */
  void *c[2];
  static int out0[1152 * 4], tags0[1152 * 2], out1[1152 * 4], tags1[1152 * 2];
  for (int i = 0; i < 2; i++) {
    c[i] = gdb_tile_new();
    gdb_tile_write_reg(c[i], 0x03C, 40);
    CHECK_EQ(cmd(c[i], 1, (unsigned)i, 2, i == 0 ? 0u : 2u, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  }
  gdb_tile_write_reg(c[0], REG_CAL_ADOPT, 0);
  for (int i = 0; i < 2; i++) gdb_tile_start(c[i], 3);
  memset(raw, 0, sizeof(raw));
  for (int m = 0; m < 3; m++) {
    gdb_tile_step(c[0], raw);
    gdb_tile_step(c[1], raw);
    gdb_tile_cascade_tags(c[0], NULL, NULL, out0, tags0);
    gdb_tile_cascade_tags(c[1], out0, tags0, out1, tags1);
    int deg = 0, set = 0;
    for (int b = 0; b < 1152; b++) {
      deg += (tags1[2 * b + 1] >> (GDB_TAG_HI_BANK + 3)) & 1;
      set += cal_tag_set(tags1, b);
    }
    CHECK(cal_tag_set(tags0, 0) == 1, "head set bit");
    CHECK(deg == 1152 && set == 0, "step %d: %d degraded, %d with set 1", m, deg, set);
    CHECK_EQ(gdb_tile_counter(c[1], 47), m + 1);
    CHECK_EQ(gdb_tile_counter(c[1], 33), m + 1);
    CHECK_EQ(gdb_tile_counter(c[1], 31), 0);
  }
  CHECK_EQ(gdb_tile_counter(c[0], 47), 0);
  for (int i = 0; i < 2; i++) gdb_tile_free(c[i]);
}

/* ---------------------------------------------------------------------------
 * 5. Commit scheduler
 * ------------------------------------------------------------------------- */
#define NCH 3

typedef struct {
  void *t[NCH];
  int n;
  int out[NCH][1152 * 4];
  int tags[NCH][1152 * 2];
  int bad_beat;   /* upstream beat of tile 1 given a wrong frame, -1 none */
} chain_t;

static void chain_new(chain_t *c, int n)
{
  memset(c, 0, sizeof(*c));
  c->n = n;
  c->bad_beat = -1;
  for (int i = 0; i < n; i++) {
    c->t[i] = gdb_tile_new();
    gdb_tile_write_reg(c->t[i], 0x03C, 40);
    int role = n == 1 ? 2 : (i == 0 ? 0 : (i == n - 1 ? 2 : 1));
    CHECK_EQ(cmd(c->t[i], 1, (unsigned)i, (unsigned)n, (unsigned)role, 0, 0, 0, NULL, 0, 0),
             GDB_ST_OK);
  }
}

static void chain_free(chain_t *c)
{
  for (int i = 0; i < c->n; i++) gdb_tile_free(c->t[i]);
}

static void chain_start(chain_t *c, unsigned frame)
{
  for (int i = 0; i < c->n; i++) gdb_tile_start(c->t[i], frame);
}

/* one step on every tile, tags passed down the chain */
static void chain_step(chain_t *c)
{
  static int raw[16 * 128 * 2];
  static int up_tags[1152 * 2];
  for (int i = 0; i < c->n; i++) {
    gdb_tile_step(c->t[i], raw);
    if (i == 0) {
      gdb_tile_cascade_tags(c->t[i], NULL, NULL, c->out[i], c->tags[i]);
    } else {
      memcpy(up_tags, c->tags[i - 1], sizeof(up_tags));
      if (i == 1 && c->bad_beat >= 0)
        up_tags[2 * c->bad_beat] ^= 0x1; /* frame tag off by one */
      gdb_tile_cascade_tags(c->t[i], c->out[i - 1], up_tags, c->out[i], c->tags[i]);
    }
  }
}

static int commit(void *t, int bank, unsigned frame)
{
  return cmd(t, 5, (unsigned)bank, frame, 0, 0, 0, 0, NULL, 0, 1);
}

#define TAG_BANK(c, i, b) (((c)->tags[i][2 * (b) + 1] >> 3) & 1)
#define TAG_SWAP(c, i, b) (((c)->tags[i][2 * (b) + 1] >> 4) & 3)
#define TAG_DEG(c, i, b) (((c)->tags[i][2 * (b) + 1] >> 6) & 1)

/* run to frame f step s (the step last run), checking tags on the way */
static void chain_run_to(chain_t *c, unsigned f, int s)
{
  for (int guard = 0; guard < 2000; guard++) {
    if (gdb_tile_frame(c->t[0]) == f && gdb_tile_step_num(c->t[0]) == s) return;
    chain_step(c);
  }
  CHECK(0, "chain never reached frame %u step %d", f, s);
}

static void test_sched_on_time(void)
{
  chain_t c;
  unsigned w[16 * 4];
  memset(w, 0, sizeof(w));
  chain_new(&c, 3);
  chain_start(&c, 9);
  /* before any step no commit is late */
  for (int i = 0; i < 3; i++) CHECK_EQ(commit(c.t[i], 1, 10), GDB_ST_OK);
  CHECK_EQ(gdb_tile_commit_status(c.t[1]), 0x300);
  CHECK_EQ(gdb_tile_commit_frame(c.t[1]), 10);
  CHECK_EQ(gdb_tile_sealed(c.t[1]), 2);
  CHECK_EQ(commit(c.t[1], 1, 10), GDB_ST_COMMIT_BUSY);
  CHECK_EQ(cmd(c.t[1], 3, 1, 0, 4, 0, 0, 0, w, 64, 1), GDB_ST_BANK_BUSY);
  CHECK_EQ(map_cmd(c.t[1], 1, 5, 1, 1, 100, 1, 1), GDB_ST_BANK_BUSY);
  CHECK_EQ(gdb_tile_counter(c.t[1], 38), 3);
  chain_run_to(&c, 9, 251);
  for (int i = 0; i < 3; i++) CHECK_EQ(TAG_SWAP(&c, i, 600), 0);
  chain_step(&c); /* 252 */
  CHECK_EQ(TAG_SWAP(&c, 0, 0), 3);
  CHECK_EQ(TAG_SWAP(&c, 1, 0), 3);
  CHECK_EQ(TAG_SWAP(&c, 2, 1151), 3);
  CHECK_EQ(gdb_tile_announce(c.t[2], NULL, NULL), 1);
  chain_run_to(&c, 9, 255);
  CHECK_EQ(TAG_SWAP(&c, 2, 1151), 3);
  CHECK_EQ(TAG_BANK(&c, 2, 1151), 0);
  chain_step(&c); /* frame 10 step 0: every tile swaps */
  for (int i = 0; i < 3; i++) {
    CHECK_EQ(TAG_BANK(&c, i, 0), 1);
    CHECK_EQ(TAG_SWAP(&c, i, 0), 0);
    CHECK_EQ(TAG_DEG(&c, i, 0), 0);
    CHECK_EQ(gdb_tile_active_bank(c.t[i]), 1);
    CHECK_EQ(gdb_tile_commit_status(c.t[i]), 0x700);
    CHECK_EQ(gdb_tile_sealed(c.t[i]), 1);
  }
  CHECK_EQ(gdb_tile_announce(c.t[2], NULL, NULL), 0);
  CHECK_EQ(commit(c.t[0], 0, 11), GDB_ST_COMMIT_BUSY);
  chain_step(&c); /* step 1 */
  CHECK_EQ(gdb_tile_commit_status(c.t[1]) & 0x100, 0x100);
  CHECK_EQ(gdb_tile_irq(c.t[1]) & GDB_IRQ_COMMIT_DONE, 0);
  chain_step(&c); /* step 2: complete */
  for (int i = 0; i < 3; i++) {
    CHECK_EQ(gdb_tile_commit_status(c.t[i]), 0x001);
    CHECK_EQ(gdb_tile_irq(c.t[i]), GDB_IRQ_COMMIT_DONE);
    CHECK_EQ(gdb_tile_sealed(c.t[i]), 0);
    CHECK_EQ(gdb_tile_counter(c.t[i], 40), 0);
    CHECK_EQ(gdb_tile_counter(c.t[i], 41), 0);
  }
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 0);
  CHECK_EQ(cmd(c.t[1], 3, 0, 0, 4, 0, 0, 0, w, 64, 1), GDB_ST_OK);
  gdb_tile_write_reg(c.t[1], 0x020, GDB_IRQ_COMMIT_DONE);
  CHECK_EQ(gdb_tile_irq(c.t[1]), 0);
  chain_free(&c);
}

static void test_sched_late(void)
{
  unsigned d[8] = {5, 1, 20, 0, 0, 0, 0, 0};
  chain_t c;
  chain_new(&c, 3);
  chain_start(&c, 19);
  chain_step(&c);
  /* head: late from the start of step 252 of F - 1 */
  CHECK_EQ(gdb_tile_cmd_at(c.t[0], d, NULL, 0, 1, 1, 19, 252), GDB_ST_LATE);
  CHECK_EQ(gdb_tile_cmd_at(c.t[0], d, NULL, 0, 1, 1, 20, 0), GDB_ST_LATE);
  CHECK_EQ(gdb_tile_counter(c.t[0], 39), 2);
  CHECK_EQ(gdb_tile_counter(c.t[0], 38), 2);
  CHECK_EQ(gdb_tile_commit_status(c.t[0]), 0);
  CHECK_EQ(gdb_tile_sealed(c.t[0]), 0);
  /* other tiles: late from the start of step 0 of F */
  CHECK_EQ(gdb_tile_cmd_at(c.t[1], d, NULL, 0, 1, 1, 19, 255), GDB_ST_OK);
  CHECK_EQ(gdb_tile_cmd_at(c.t[2], d, NULL, 0, 1, 1, 20, 0), GDB_ST_LATE);
  /* serial compare across the wrap of the frame number */
  d[2] = 0x00000002u;
  CHECK_EQ(gdb_tile_cmd_at(c.t[2], d, NULL, 0, 1, 1, 0xFFFFFFFFu, 200), GDB_ST_OK);
  chain_free(&c);
  chain_new(&c, 3);
  chain_start(&c, 19);
  chain_run_to(&c, 19, 251);
  CHECK_EQ(commit(c.t[0], 1, 20), GDB_ST_OK);
  chain_free(&c);
  chain_new(&c, 3);
  chain_start(&c, 19);
  chain_run_to(&c, 19, 252);
  CHECK_EQ(commit(c.t[0], 1, 20), GDB_ST_LATE);
  chain_run_to(&c, 20, 3);
  CHECK_EQ(gdb_tile_active_bank(c.t[0]), 0);
  CHECK_EQ(TAG_BANK(&c, 2, 0), 0);
  chain_free(&c);
}

static void test_sched_split(void)
{
  chain_t c;
  /* one wrong frame tag in beat 0 of step 252: the mid latches at 253 */
  chain_new(&c, 3);
  chain_start(&c, 4);
  for (int i = 0; i < 3; i++) CHECK_EQ(commit(c.t[i], 1, 5), GDB_ST_OK);
  chain_run_to(&c, 4, 251);
  c.bad_beat = 0;
  chain_step(&c);
  c.bad_beat = -1;
  CHECK_EQ(gdb_tile_counter(c.t[1], 27), 1);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 1);
  CHECK_EQ(TAG_DEG(&c, 1, 1151), 1);
  CHECK_EQ(TAG_SWAP(&c, 1, 1151), 0);
  CHECK_EQ(TAG_DEG(&c, 2, 10), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 1);
  chain_step(&c);
  CHECK_EQ(TAG_SWAP(&c, 1, 0), 3);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 0);
  chain_run_to(&c, 5, 0);
  for (int i = 0; i < 3; i++) CHECK_EQ(gdb_tile_active_bank(c.t[i]), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 1);
  chain_free(&c);
  /* a bad beat in the middle: the beats before it latch the announcement */
  chain_new(&c, 3);
  chain_start(&c, 4);
  for (int i = 0; i < 3; i++) CHECK_EQ(commit(c.t[i], 1, 5), GDB_ST_OK);
  chain_run_to(&c, 4, 254);
  c.bad_beat = 500;
  chain_step(&c);
  c.bad_beat = -1;
  CHECK_EQ(TAG_DEG(&c, 1, 499), 0);
  CHECK_EQ(TAG_DEG(&c, 1, 500), 1);
  CHECK_EQ(TAG_SWAP(&c, 1, 1000), 3);
  CHECK_EQ(gdb_tile_counter(c.t[1], 27), 1);
  chain_run_to(&c, 5, 0);
  for (int i = 0; i < 3; i++) CHECK_EQ(gdb_tile_active_bank(c.t[i]), 1);
  chain_free(&c);
}

static void test_sched_cancel_missed(void)
{
  chain_t c;
  /* mid armed without an announcement: cancelled */
  chain_new(&c, 3);
  chain_start(&c, 7);
  CHECK_EQ(commit(c.t[1], 1, 8), GDB_ST_OK);
  chain_run_to(&c, 8, 0);
  CHECK_EQ(gdb_tile_active_bank(c.t[1]), 0);
  CHECK_EQ(gdb_tile_commit_status(c.t[1]), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_irq(c.t[1]), GDB_IRQ_COMMIT_CANCEL);
  CHECK_EQ(gdb_tile_counter(c.t[1], 40), 1);
  CHECK_EQ(gdb_tile_counter(c.t[1], 41), 0);
  CHECK_EQ(gdb_tile_sealed(c.t[1]), 0);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 0);
  /* head and tail armed, mid not: the mid misses and is degraded */
  CHECK_EQ(commit(c.t[0], 1, 9), GDB_ST_OK);
  CHECK_EQ(commit(c.t[2], 1, 9), GDB_ST_OK);
  chain_run_to(&c, 9, 0);
  CHECK_EQ(gdb_tile_active_bank(c.t[0]), 1);
  CHECK_EQ(gdb_tile_active_bank(c.t[1]), 0);
  CHECK_EQ(gdb_tile_active_bank(c.t[2]), 1);
  CHECK_EQ(gdb_tile_counter(c.t[1], 41), 1);
  CHECK_EQ(gdb_tile_degraded(c.t[1]), 1);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 1);
  CHECK_EQ(TAG_DEG(&c, 2, 0), 1);
  CHECK_EQ(TAG_BANK(&c, 1, 0), 0);
  CHECK_EQ(gdb_tile_counter(c.t[1], 28), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 28), 1);
  chain_step(&c);
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 2);
  /* the chain returns to bank 0 at frame 10: the mid agrees again */
  CHECK_EQ(commit(c.t[0], 0, 10), GDB_ST_COMMIT_BUSY);
  chain_run_to(&c, 9, 2);
  CHECK_EQ(commit(c.t[0], 1, 10), GDB_ST_BANK_ACTIVE);
  CHECK_EQ(commit(c.t[0], 0, 10), GDB_ST_OK);
  CHECK_EQ(commit(c.t[2], 0, 10), GDB_ST_OK);
  chain_run_to(&c, 9, 255);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 1);
  chain_step(&c);
  CHECK_EQ(gdb_tile_degraded(c.t[1]), 0);
  CHECK_EQ(TAG_DEG(&c, 1, 0), 0);
  CHECK_EQ(TAG_DEG(&c, 2, 0), 0);
  CHECK_EQ(gdb_tile_counter(c.t[1], 41), 1);
  for (int i = 0; i < 3; i++) CHECK_EQ(gdb_tile_active_bank(c.t[i]), 0);
  /* an armed mid with the other bank announced: cancelled, missed, degraded */
  chain_run_to(&c, 10, 5);
  CHECK_EQ(commit(c.t[0], 1, 11), GDB_ST_OK);
  gdb_tile_write_reg(c.t[1], 0x020, 0xFFFFFFFFu);
  chain_run_to(&c, 11, 0);
  CHECK_EQ(gdb_tile_counter(c.t[1], 41), 2);
  CHECK_EQ(gdb_tile_degraded(c.t[1]), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 41), 1);
  chain_free(&c);
  /* head and mid armed to bank 1, tail armed to bank 0 is BANK_ACTIVE; the
   * tail armed for another bank than announced cancels and misses */
  chain_new(&c, 3);
  CHECK_EQ(cmd(c.t[2], 5, 1, 0, 0, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  CHECK_EQ(gdb_tile_commit_status(c.t[2]), 0x001);
  CHECK_EQ(gdb_tile_irq(c.t[2]), GDB_IRQ_COMMIT_DONE);
  chain_start(&c, 2);
  CHECK_EQ(commit(c.t[0], 1, 3), GDB_ST_OK);
  CHECK_EQ(commit(c.t[2], 0, 3), GDB_ST_OK);
  chain_run_to(&c, 3, 0);
  CHECK_EQ(gdb_tile_commit_status(c.t[2]) & 0x1FF, GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_counter(c.t[2], 40), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 41), 1);
  CHECK_EQ(gdb_tile_degraded(c.t[2]), 1);
  CHECK_EQ(gdb_tile_active_bank(c.t[2]), 1);
  /* no announcement at the next decision point: still degraded */
  chain_run_to(&c, 4, 0);
  CHECK_EQ(gdb_tile_degraded(c.t[2]), 1);
  chain_free(&c);
}

static void test_sched_stranded(void)
{
  chain_t c;
  unsigned d[8] = {5, 1, 6, 0, 0, 0, 0, 0};
  chain_new(&c, 3);
  /* disable while pending */
  chain_start(&c, 5);
  chain_step(&c);
  CHECK_EQ(commit(c.t[0], 1, 6), GDB_ST_OK);
  gdb_tile_disable(c.t[0]);
  CHECK_EQ(gdb_tile_commit_status(c.t[0]), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_counter(c.t[0], 40), 1);
  CHECK_EQ(gdb_tile_sealed(c.t[0]), 0);
  /* the next commit works */
  chain_start(&c, 5);
  CHECK_EQ(commit(c.t[0], 1, 6), GDB_ST_OK);
  /* preset while pending: cancelled at the frame start that takes it */
  gdb_tile_write_reg(c.t[0], 0x02C, 5000);
  gdb_tile_write_reg(c.t[0], 0x008, 3);
  CHECK_EQ(gdb_tile_preset_pending(c.t[0]), 1);
  chain_run_to(&c, 5, 255);
  CHECK_EQ(gdb_tile_commit_status(c.t[0]) & 0x100, 0x100);
  CHECK_EQ(TAG_SWAP(&c, 0, 0), 3);
  chain_step(&c);
  CHECK_EQ(gdb_tile_frame(c.t[0]), 5000);
  CHECK_EQ(gdb_tile_preset_pending(c.t[0]), 0);
  CHECK_EQ(gdb_tile_commit_status(c.t[0]), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_active_bank(c.t[0]), 0);
  CHECK_EQ(gdb_tile_counter(c.t[0], 40), 2);
  /* a commit whose frame has passed is late */
  d[2] = 6;
  CHECK_EQ(gdb_tile_cmd(c.t[0], d, NULL, 0, 1), GDB_ST_LATE);
  CHECK_EQ(gdb_tile_cmd(c.t[1], d, NULL, 0, 1), GDB_ST_LATE);
  /* armed before the first step for a frame already past at the first
   * decision point: cancelled there */
  gdb_tile_disable(c.t[1]);
  gdb_tile_start(c.t[1], 6000);
  CHECK_EQ(gdb_tile_cmd(c.t[1], d, NULL, 0, 1), GDB_ST_OK);
  static int raw[16 * 128 * 2];
  gdb_tile_step(c.t[1], raw);
  CHECK_EQ(gdb_tile_commit_status(c.t[1]), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_counter(c.t[1], 40), 1);
  d[2] = 6001;
  CHECK_EQ(gdb_tile_cmd(c.t[1], d, NULL, 0, 1), GDB_ST_OK);
  chain_free(&c);
}

static void test_sched_rules(void)
{
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], up[1152 * 4], out[1152 * 4], otags[1152 * 2];
  unsigned w[16];
  chain_t c;
  memset(w, 0, sizeof(w));
  memset(up, 0, sizeof(up));
  chain_new(&c, 3);
  chain_start(&c, 30);
  /* LATE comes before BANK_INVALID */
  CHECK_EQ(cmd(c.t[1], 3, 1, 0, 2, 0, 0, 0, w, 16, 1), GDB_ST_BUS_ERROR);
  unsigned d[8] = {5, 1, 31, 0, 0, 0, 0, 0};
  CHECK_EQ(gdb_tile_cmd_at(c.t[1], d, NULL, 0, 1, 1, 31, 0), GDB_ST_LATE);
  CHECK_EQ(gdb_tile_cmd_at(c.t[1], d, NULL, 0, 1, 1, 30, 255), GDB_ST_BANK_INVALID);
  chain_free(&c);
  /* a swap flag outside steps 252 to 255 latches nothing */
  void *t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 1, 3, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 5);
  for (int m = 0; m < 101; m++) gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  for (int b = 0; b < 1152; b++) tags[2 * b + 1] |= 3 << 4;
  gdb_tile_cascade_tags(t, up, tags, out, otags);
  CHECK_EQ(gdb_tile_announce(t, NULL, NULL), 0);
  CHECK_EQ((otags[1] >> 4) & 3, 0);
  gdb_tile_free(t);
  /* armed for a past frame with the other bank announced: cancelled and
   * missed */
  t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 1, 3, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 9);
  d[2] = 9;
  for (int m = 0; m < 256; m++) {
    gdb_tile_step(t, raw);
    if (m == 0) CHECK_EQ(gdb_tile_cmd_at(t, d, NULL, 0, 1, 0, 0, 0), GDB_ST_OK);
    gdb_tile_local(t, beats, tags);
    if (m >= 252)
      for (int b = 0; b < 1152; b++) tags[2 * b + 1] |= 3 << 4;
    gdb_tile_cascade_tags(t, up, tags, out, otags);
  }
  CHECK_EQ(gdb_tile_commit_status(t) & 0x1FF, 0x100);
  CHECK_EQ(gdb_tile_counter(t, 40), 0);
  gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_commit_status(t) & 0x1FF, GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_counter(t, 40), 1);
  CHECK_EQ(gdb_tile_counter(t, 41), 1);
  CHECK_EQ(gdb_tile_degraded(t), 1);
  gdb_tile_free(t);
}

/* a cut upstream step on a mid: beats past the cut alone and degraded, each
 * counted local_alone, silent steps likewise, one beat error at the next
 * whole upstream step */
static void test_cut_upstream(void)
{
  chain_t c;
  chain_new(&c, 3);
  chain_start(&c, 4);
  chain_step(&c);
  gdb_tile_up_short(c.t[1], 601);
  chain_step(&c);
  for (int b = 0; b < 1152; b++) CHECK_EQ(TAG_DEG(&c, 1, b), b >= 601);
  CHECK_EQ(gdb_tile_counter(c.t[1], 31), 1152 - 601);
  CHECK_EQ(gdb_tile_counter(c.t[1], 29), 0);
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 1);
  gdb_tile_up_short(c.t[1], 0);
  chain_step(&c);
  for (int b = 0; b < 1152; b++) CHECK_EQ(TAG_DEG(&c, 1, b), 1);
  CHECK_EQ(gdb_tile_counter(c.t[1], 31), 2 * 1152 - 601);
  chain_step(&c);
  for (int b = 0; b < 1152; b++) CHECK_EQ(TAG_DEG(&c, 1, b), 0);
  CHECK_EQ(gdb_tile_counter(c.t[1], 29), 1);
  CHECK_EQ(gdb_tile_counter(c.t[2], 33), 2);
  chain_step(&c);
  CHECK_EQ(gdb_tile_counter(c.t[1], 29), 1);
  /* a cut after beat 1,151 leaves a whole step */
  gdb_tile_up_short(c.t[1], 1152);
  chain_step(&c);
  chain_step(&c);
  CHECK_EQ(gdb_tile_counter(c.t[1], 29), 1);
  CHECK_EQ(gdb_tile_counter(c.t[1], 31), 2 * 1152 - 601);
  chain_free(&c);
}

/* local beats sent alone without beat timing: an older whole upstream step
 * counts every beat, a step that breaks at beat 1 counts none */
static void test_casc_alone(void)
{
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], out[1152 * 4], otags[1152 * 2];
  void *t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 3, 7, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 21);
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  for (int b = 0; b < 1152; b++) tags[2 * b] ^= 1;
  gdb_tile_cascade_tags(t, beats, tags, out, otags);
  CHECK_EQ(gdb_tile_counter(t, 31), 1152);
  CHECK_EQ(gdb_tile_counter(t, 27), 0);
  CHECK_EQ((otags[2 * 600 + 1] >> 6) & 1, 1);
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  tags[0] ^= 1;
  gdb_tile_cascade_tags(t, beats, tags, out, otags);
  CHECK_EQ(gdb_tile_counter(t, 31), 1152);
  CHECK_EQ(gdb_tile_counter(t, 27), 1);
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  gdb_tile_cascade_tags(t, beats, tags, out, otags);
  CHECK_EQ(gdb_tile_counter(t, 31), 1152);
  CHECK_EQ((otags[1] >> 6) & 1, 0);
  gdb_tile_free(t);
}

/* One timed step at local0 with upstream beat b taken at up[b] (-1 never),
 * prev_up the previous step's, and the next local step 1,280 cycles later.
 * Returns the local_alone count of the step and the first beat of the
 * paired run that ends the step (-1 when the last beat leaves alone). */
static long long time_run(void *t, long long local0, const long long *up,
                          const long long *prev_up, long long next_up0, int older,
                          int *first_paired)
{
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], out[1152 * 4], otags[1152 * 2];
  gdb_casc_time_t tm;
  long long before = (long long)gdb_tile_counter(t, 31);
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  if (older)
    for (int b = 0; b < 1152; b++) tags[2 * b] ^= 1;
  tm.local0 = local0;
  tm.next_local0 = local0 + 1280;
  tm.up = up;
  tm.prev_up = prev_up;
  tm.next_up0 = next_up0;
  tm.known = local0 + 1149;
  CHECK_EQ(gdb_tile_casc_time(t, tags, &tm), 0);
  tm.known = local0 + 100000;
  CHECK_EQ(gdb_tile_casc_time(t, tags, &tm), 1);
  gdb_tile_cascade_tags(t, beats, tags, out, otags);
  *first_paired = -1;
  for (int b = 1151; b >= 0; b--) {
    if ((otags[2 * b + 1] >> 6) & 1) break;
    *first_paired = b;
  }
  return (long long)gdb_tile_counter(t, 31) - before;
}

/* the same with the upstream lag cycles behind and the previous call's
 * upstream as prev_up */
static long long time_step(void *t, long long local0, int lag, int older, long long next_up0,
                           int *first_paired)
{
  static long long up[2][1152];
  static int cur = 0;
  static void *last_tile = NULL;
  const long long *prev = last_tile == t ? up[cur] : NULL;
  cur ^= 1;
  last_tile = t;
  for (int b = 0; b < 1152; b++) up[cur][b] = local0 + lag + b;
  return time_run(t, local0, up[cur], prev, next_up0, older, first_paired);
}

/* the wait rule of datasheet 3.5 on beat timing: the local FIFO holds 79
 * beats from 75 cycles after the nominal cycle of beat 0, and an upstream
 * beat is at its head 3 cycles after its take (interface section 5). A lag
 * of 72 pairs every beat, from 73 the FIFO fills and the 78 beats queued at
 * the step end pair, and from 152 the first of them waits out its 79 cycles */
static void test_casc_time(void)
{
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2];
  static long long up[1152];
  gdb_casc_time_t tm;
  int first;
  void *t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 3, 7, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 21);
  CHECK_EQ(time_step(t, 10000, 72, 0, -1, &first), 0);
  CHECK_EQ(first, 0);
  CHECK_EQ(time_step(t, 20000, 73, 0, -1, &first), 1074);
  CHECK_EQ(first, 1074);
  CHECK_EQ(time_step(t, 30000, 151, 0, -1, &first), 1074);
  CHECK_EQ(first, 1074);
  CHECK_EQ(time_step(t, 40000, 152, 0, -1, &first), 1075);
  CHECK_EQ(first, 1075);

  /* an older step: beat 1,074 waits out the limit after the last upstream
   * beat is discarded and marks the upstream absent, the 52 behind it that
   * reach the head up to the next take leave counted, and the next upstream
   * step passes the rest */
  CHECK_EQ(time_step(t, 50000, 0, 1, 51280, &first), 1075 + 52);
  CHECK_EQ(first, -1);

  /* 236 late: the next local step fills the FIFO behind the queued beats,
   * and the next step, 108 late, starts 78 cycles behind its own time */
  CHECK_EQ(time_step(t, 60000, 236, 0, 61388, &first), 1152);
  CHECK_EQ(first, -1);
  CHECK_EQ(time_step(t, 61280, 108, 0, -1, &first), 1074);
  CHECK_EQ(first, 1074);

  /* a break is not covered */
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  tags[2 * 7] ^= 1;
  for (int b = 0; b < 1152; b++) up[b] = 80000 + b;
  tm.local0 = 80000;
  tm.next_local0 = -1;
  tm.up = up;
  tm.prev_up = NULL;
  tm.next_up0 = -1;
  tm.known = 90000;
  CHECK_EQ(gdb_tile_casc_time(t, tags, &tm), -1);
  gdb_tile_free(t);
}

/* A started tile at position 3 and the take cycles of the cut step from
 * 10,000 and of the next step from next0, or none when next0 is negative */
static void *cut_tile(long long up[2][1152], int cut, long long next0)
{
  void *t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 3, 7, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 21);
  for (int b = 0; b < 1152; b++) {
    up[0][b] = b < cut ? 10000 + b : -1;
    up[1][b] = next0 < 0 ? -1 : next0 + b;
  }
  return t;
}

/* The upstream absent rule of datasheet 3.5 on beat timing. The upstream
 * stops after beat cut of the step at 10,000 (local beat 0 of step n at
 * 10,000 + 1,280 n). Returns the local_alone counts of that step and of the
 * next, in which the upstream returns lag cycles behind, and the first
 * paired beat of the next step. */
static void casc_cut(int cut, int lag, long long *alone_cut, long long *alone_next,
                     int *first)
{
  static long long up[2][1152];
  int unused;
  void *t = cut_tile(up, cut, 11280 + lag);
  *alone_cut = time_run(t, 10000, up[0], NULL, -1, 0, &unused);
  *alone_next = time_run(t, 11280, up[1], up[0], -1, 0, first);
  gdb_tile_free(t);
}

/* The same cut with the upstream silent in the next step, whose local beat
 * 0 must leave in cycle leave: every beat of it leaves alone and counted,
 * and the last one is decided in leave + 1,151. */
static void casc_gap(int cut, long long leave)
{
  static int raw[16 * 128 * 2];
  static int beats[1152 * 4], tags[1152 * 2], out[1152 * 4], otags[1152 * 2];
  static long long up[2][1152];
  gdb_casc_time_t tm;
  int unused;
  void *t = cut_tile(up, cut, -1);
  CHECK_EQ(time_run(t, 10000, up[0], NULL, -1, 0, &unused), 1152 - cut);
  long long before = (long long)gdb_tile_counter(t, 31);
  gdb_tile_step(t, raw);
  gdb_tile_local(t, beats, tags);
  tm.local0 = 11280;
  tm.next_local0 = 12560;
  tm.up = up[1];
  tm.prev_up = up[0];
  tm.next_up0 = -1;
  tm.known = leave + 1150;
  CHECK_EQ(gdb_tile_casc_time(t, tags, &tm), 0);
  tm.known = leave + 1151;
  CHECK_EQ(gdb_tile_casc_time(t, tags, &tm), 1);
  gdb_tile_cascade_tags(t, beats, tags, out, otags);
  CHECK_EQ((long long)gdb_tile_counter(t, 31) - before, 1152);
  gdb_tile_free(t);
}

static void test_casc_absent(void)
{
  static long long up[4][1152];
  long long alone, next;
  int first;

  /* beat 1,100 waits 79 cycles and marks the upstream absent, the 51
   * behind it leave at once, and a step whose upstream leads pairs whole */
  void *t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 3, 7, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 21);
  for (int b = 0; b < 1152; b++) {
    up[0][b] = b < 1100 ? 10000 + b : -1;
    up[1][b] = -1;
    up[2][b] = -1;
    up[3][b] = 13830 + b;
  }
  CHECK_EQ(time_run(t, 10000, up[0], NULL, -1, 0, &first), 52);
  CHECK_EQ(first, -1);

  /* the next step's beat 0 reaches the head 180 cycles after the last
   * take, so it waits as usual, and the step after it leaves at once */
  CHECK_EQ(time_run(t, 11280, up[1], up[0], -1, 0, &first), 1152);
  CHECK_EQ(time_run(t, 12560, up[2], up[1], -1, 0, &first), 1152);
  CHECK_EQ(time_run(t, 13840, up[3], up[2], -1, 0, &first), 0);
  CHECK_EQ(first, 0);
  gdb_tile_free(t);

  /* the same cut, the upstream back 20 cycles behind two silent steps: the
   * 22 beats that reach the head up to the cycle of its first take leave
   * alone */
  t = gdb_tile_new();
  CHECK_EQ(cmd(t, 1, 3, 7, 1, 0, 0, 0, NULL, 0, 0), GDB_ST_OK);
  gdb_tile_start(t, 21);
  for (int b = 0; b < 1152; b++) up[3][b] = 13860 + b;
  CHECK_EQ(time_run(t, 10000, up[0], NULL, -1, 0, &first), 52);
  CHECK_EQ(time_run(t, 11280, up[1], up[0], -1, 0, &first), 1152);
  CHECK_EQ(time_run(t, 12560, up[2], up[1], -1, 0, &first), 1152);
  CHECK_EQ(time_run(t, 13840, up[3], up[2], -1, 0, &first), 22);
  CHECK_EQ(first, 22);
  gdb_tile_free(t);

  /* the window with the upstream back 40 cycles late (first take 11,320):
   * beat 0 of that step, at the head from 11,279, leaves at once when the
   * last take before the cut was 257 cycles before, and in cycle 11,280
   * when it was 256. The beats behind it leave alone up to 11,320. */
  casc_cut(1023, 40, &alone, &next, &first);
  CHECK_EQ(alone, 1152 - 1023);
  CHECK_EQ(next, 42);
  CHECK_EQ(first, 42);
  casc_cut(1024, 40, &alone, &next, &first);
  CHECK_EQ(alone, 1152 - 1024);
  CHECK_EQ(next, 41);
  CHECK_EQ(first, 41);

  /* last take at 11,059 and 11,063: beat 0 leaves on the window in 11,316
   * and 11,320, and the beats behind it up to 11,320. At 11,064 the take
   * at 11,320 comes while beat 0 still waits, and the step pairs whole. */
  casc_cut(1060, 40, &alone, &next, &first);
  CHECK_EQ(next, 5);
  CHECK_EQ(first, 5);
  casc_cut(1064, 40, &alone, &next, &first);
  CHECK_EQ(next, 1);
  CHECK_EQ(first, 1);
  casc_cut(1065, 40, &alone, &next, &first);
  CHECK_EQ(next, 0);
  CHECK_EQ(first, 0);

  /* the cycle beat 0 leaves with the upstream silent after the cut: beat
   * 1,151 follows it by 1,151 cycles. It expires in 11,355, where 79 beats
   * of its step have entered the local FIFO, before its wait limit. */
  casc_gap(1023, 11279); /* last take 11,022: at once */
  casc_gap(1024, 11280); /* 11,023: first cycle outside the window */
  casc_gap(1060, 11316); /* 11,059 */
  casc_gap(1098, 11354); /* 11,097: one cycle before it expires */
  casc_gap(1099, 11355); /* 11,098: window and full FIFO together */
  casc_gap(1100, 11355); /* 11,099: expires inside the window */

  /* a silent step after the cut: the next step's beat 0, at the upstream
   * head from 12,403, passes the 104 beats still queued, uncounted */
  t = cut_tile(up, 1100, -1);
  CHECK_EQ(time_run(t, 10000, up[0], NULL, -1, 0, &first), 52);
  CHECK_EQ(time_run(t, 11280, up[1], up[0], 12400, 0, &first), 1048);
  gdb_tile_free(t);

  /* a whole step within the wait never marks the upstream absent */
  casc_cut(1152, 40, &alone, &next, &first);
  CHECK_EQ(alone, 0);
  CHECK_EQ(next, 0);
  CHECK_EQ(first, 0);
}

/* An acquisition armed at the enable takes its first frame start at the
 * strobe (interface section 2.1), also when a disable cuts it before a step,
 * and a disable before the strobe numbers nothing */
static void test_frame_cut(void)
{
  void *t = gdb_tile_new();
  static int raw[16 * 128 * 2];
  memset(raw, 0, sizeof(raw));

  /* cut after the strobe, before step 0 */
  CHECK_EQ(gdb_tile_strobe(t), 0);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_next_frame(t), 0);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_frame(t), 0);
  CHECK_EQ(gdb_tile_strobe(t), 0);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 1);

  /* cut before the strobe */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_strobe(t), 0);
  CHECK_EQ(gdb_tile_next_frame(t), 1);

  /* the next acquisition runs from frame 1 */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_frame(t), 1);
  CHECK_EQ(gdb_tile_step_num(t), 0);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 2);

  /* preset armed, cut before the strobe: still armed */
  gdb_tile_write_reg(t, REG_PRESET, 0x500);
  gdb_tile_write_reg(t, REG_CTRL, 3);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_preset_pending(t), 1);
  CHECK_EQ(gdb_tile_frame(t), 1);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_preset_pending(t), 1);
  CHECK_EQ(gdb_tile_next_frame(t), 2);

  /* preset taken at the strobe, cut before step 0 */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_preset_pending(t), 0);
  CHECK_EQ(gdb_tile_frame(t), 0x500);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 0x501);

  /* a step of a waiting acquisition takes the strobe first */
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_frame(t), 0x501);
  CHECK_EQ(gdb_tile_strobe(t), 0);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 0x502);

  /* NEXT written while waiting is adopted at the strobe */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | GDB_ST_PENDING);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_IN_FLIGHT | CAL_SET | GDB_ST_OK);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_DONE);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_OK);
  CHECK_EQ(gdb_tile_next_frame(t), 0x503);

  /* FRAME_COUNT named while waiting: pending, then late at the strobe */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_frame(t), 0x502);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 0x502);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | CAL_SET | GDB_ST_PENDING);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_SET | GDB_ST_LATE);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 0x504);

  /* the frame the strobe numbers, adopted there */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 0x504);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_IN_FLIGHT | GDB_ST_OK);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_OK);
  CHECK_EQ(gdb_tile_next_frame(t), 0x505);

  /* pending, cancelled by a disable before the strobe */
  gdb_tile_write_reg(t, REG_IRQ_STATUS, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_write_reg(t, REG_CAL_FRAME, 0x505);
  gdb_tile_write_reg(t, REG_CAL_ADOPT, 0);
  CHECK_EQ(gdb_tile_cal_status(t), CAL_PENDING | GDB_ST_PENDING);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_cal_status(t), GDB_ST_CANCELLED);
  CHECK_EQ(gdb_tile_irq(t), GDB_IRQ_CAL_ERROR);
  CHECK_EQ(gdb_tile_strobe(t), 0);
  CHECK_EQ(gdb_tile_next_frame(t), 0x505);

  /* a preset of the last number wraps to 0 */
  gdb_tile_write_reg(t, REG_PRESET, 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 3);
  gdb_tile_arm(t);
  CHECK_EQ(gdb_tile_strobe(t), 1);
  CHECK_EQ(gdb_tile_frame(t), 0xFFFFFFFFu);
  gdb_tile_write_reg(t, REG_CTRL, 0);
  CHECK_EQ(gdb_tile_next_frame(t), 0);
  gdb_tile_write_reg(t, REG_CTRL, 1);
  gdb_tile_arm(t);
  gdb_tile_step(t, raw);
  CHECK_EQ(gdb_tile_frame(t), 0);
  gdb_tile_free(t);
}

/* counter 18 counts the enabled lanes of the first overflow cycle only, and
 * a new acquisition counts again */
static void test_lane_overflow(void)
{
  void *t = gdb_tile_new();
  gdb_tile_write_reg(t, 0x048, 0xFFBFu);
  gdb_tile_start(t, 0);
  gdb_tile_lane_full(t, 3, 1000);
  gdb_tile_lane_full(t, 6, 1000);
  gdb_tile_lane_full(t, 9, 1000);
  gdb_tile_lane_full(t, 1, 1001);
  gdb_tile_lane_full(t, 2, 1003);
  CHECK_EQ(gdb_tile_counter(t, 18), 2);
  gdb_tile_start(t, 1);
  gdb_tile_lane_full(t, 5, 5000);
  gdb_tile_lane_full(t, 4, 5001);
  CHECK_EQ(gdb_tile_counter(t, 18), 3);
  gdb_tile_free(t);
}

static void test_sched(void)
{
  test_lane_overflow();
  test_casc_alone();
  test_casc_time();
  test_casc_absent();
  test_sched_rules();
  test_sched_on_time();
  test_sched_late();
  test_sched_split();
  test_sched_cancel_missed();
  test_sched_stranded();
}

/* ---------------------------------------------------------------------------
 * 6. Covariance estimation
 * ------------------------------------------------------------------------- */
#define COV_SUB 5

typedef struct {
  int i[GDB_NSLOT];
  int q[GDB_NSLOT];
  unsigned long long map[GDB_NSLOT];
  int bank, cal, degraded;
} cov_beats_t;

static unsigned long long cov_map(int valid, int sub)
{
  return ((unsigned long long)valid << 35) | ((unsigned long long)sub << 27) | (3u << 16) | 0x4000u;
}

static void cov_tag(unsigned frame, int step, int beat, int bank, int degraded, int cal,
                    unsigned *lo, unsigned *hi)
{
  *lo = (frame & 0xFFFFu) | ((unsigned)step << 16) | (((unsigned)beat & 0xFFu) << 24);
  *hi = ((unsigned)beat >> 8) | ((unsigned)bank << GDB_TAG_HI_BANK) |
        ((unsigned)degraded << (GDB_TAG_HI_BANK + 3)) | ((unsigned)cal << GDB_TAG_HI_CAL);
}

static void cov_fill(cov_beats_t *s, int amp)
{
  for (int k = 0; k < GDB_NSLOT; k++) {
    s->i[k] = rrange(-amp, amp - 1);
    s->q[k] = rrange(-amp, amp - 1);
  }
}

static void cov_send(void *c, const cov_beats_t *s, unsigned frame, int step, int beat)
{
  unsigned lo, hi;
  cov_tag(frame, step, beat, s->bank, s->degraded, s->cal, &lo, &hi);
  gdb_cov_beat(c, lo, hi, s->map[2 * beat], s->map[2 * beat + 1], s->i[2 * beat] & 0xFFFFFF,
               s->q[2 * beat] & 0xFFFFFF, s->i[2 * beat + 1] & 0xFFFFFF,
               s->q[2 * beat + 1] & 0xFFFFFF);
}

/* Beats 0 to upto of a step; beats before the named ones carry nothing */
static void cov_step(void *c, const cov_beats_t *s, unsigned frame, int step, int first,
                     int slots, int upto)
{
  int last_beat = (first + slots - 1) / 2;
  if (upto < 0 || upto > last_beat + 1) upto = last_beat + 1;
  if (upto >= GDB_NBEAT) upto = GDB_NBEAT - 1;
  for (int b = 0; b <= upto; b++)
    if (b == 0 || b >= first / 2) cov_send(c, s, frame, step, b);
}

/* Independent sums of the pairs in row order */
static void cov_ref_add(long long *re, long long *im, const cov_beats_t *s, int first, int slots)
{
  int k = 0;
  for (int a = first; a < first + slots; a++)
    for (int b = a; b < first + slots; b++, k++) {
      re[k] += (long long)s->i[a] * s->i[b] + (long long)s->q[a] * s->q[b];
      im[k] += (long long)s->q[a] * s->i[b] - (long long)s->i[a] * s->q[b];
    }
}

static int cov_ref_match(void *c, const long long *re, const long long *im, int pairs)
{
  int bad = 0;
  for (int k = 0; k < pairs; k++)
    if (gdb_cov_re(c, k) != re[k] || gdb_cov_im(c, k) != im[k]) bad++;
  return bad;
}

static long long cov_le(const unsigned char *p, int bytes)
{
  unsigned long long v = 0;
  for (int b = bytes - 1; b >= 0; b--) v = (v << 8) | p[b];
  return (long long)v;
}

static void cov_map_all(cov_beats_t *s, int sub)
{
  for (int k = 0; k < GDB_NSLOT; k++) s->map[k] = cov_map(1, sub);
}

static unsigned cov_desc_check(unsigned w0, unsigned first, unsigned last, unsigned frames,
                               unsigned addr, unsigned w5, unsigned w6, int busy, int slots)
{
  unsigned d[8] = {w0, first, last, frames, addr, w5, w6, 0xDEADBEEFu};
  return (unsigned)gdb_cov_check(d, busy, slots);
}

static void test_cov_check(void)
{
  const unsigned base = 0x00600000u;
  const int full = 2304, reduced = 576;
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base, 0, 0, 0, full), GDB_ST_OK);
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base, 0, 0, 1, full), GDB_ST_COV_BUSY);
  CHECK_EQ(cov_desc_check(8, 2288, 2303, 255, base, 0, 0, 0, full), GDB_ST_OK);
  CHECK_EQ(cov_desc_check(8, 0, 15, 1, base, 0, 0, 0, full), GDB_ST_OK);

  /* every field cause is BAD_FIELD ahead of COV_BUSY */
  CHECK_EQ(cov_desc_check(8 | 0x100, 10, 11, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10 | 0x1000, 11, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11 | 0x80000000u, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11, 0x101, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base, 1, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base, 0, 0x80, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 10, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 11, 10, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 26, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 25, 1, base, 0, 0, 1, full), GDB_ST_COV_BUSY);
  CHECK_EQ(cov_desc_check(8, 2300, 2304, 1, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11, 0, base, 0, 0, 1, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base + 8, 0, 0, 1, full), GDB_ST_BAD_FIELD);

  /* 4 kB rule: J = 2 is 64 bytes, J = 16 is 2,192 */
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base + 0xFC0, 0, 0, 0, full), GDB_ST_OK);
  CHECK_EQ(cov_desc_check(8, 10, 11, 1, base + 0xFD0, 0, 0, 0, full), GDB_ST_BAD_FIELD);
  CHECK_EQ(cov_desc_check(8, 10, 25, 1, base + 0x770, 0, 0, 0, full), GDB_ST_OK);
  CHECK_EQ(cov_desc_check(8, 10, 25, 1, base + 0x780, 0, 0, 1, full), GDB_ST_BAD_FIELD);

  /* reduced slot range */
  CHECK_EQ(cov_desc_check(8, 560, 575, 1, base, 0, 0, 0, reduced), GDB_ST_OK);
  CHECK_EQ(cov_desc_check(8, 561, 576, 1, base, 0, 0, 1, reduced), GDB_ST_BAD_FIELD);
}

/* Open at step 0 of the next frame, close after step 255 of the last one, at
 * a frame outside the window or at 256 N samples */
static void test_cov_window(void)
{
  static cov_beats_t s;
  static long long re[GDB_COV_MAX_PAIRS], im[GDB_COV_MAX_PAIRS];
  unsigned char block[GDB_COV_BLOCK_MAX_BYTES];
  void *c = gdb_cov_new();
  memset(&s, 0, sizeof(s));
  cov_map_all(&s, COV_SUB);

  CHECK_EQ(gdb_cov_state(c), GDB_COV_IDLE);
  gdb_cov_arm(c, 10, 2, 1);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_ARMED);
  CHECK_EQ(gdb_cov_block(c, block), 0);
  for (int step = 250; step < 256; step++) {
    cov_fill(&s, 1 << 20);
    cov_step(c, &s, 7, step, 10, 2, -1);
  }
  CHECK_EQ(gdb_cov_state(c), GDB_COV_ARMED);
  memset(re, 0, sizeof(re));
  memset(im, 0, sizeof(im));
  for (int step = 0; step < 256; step++) {
    cov_fill(&s, 1 << 23);
    cov_step(c, &s, 8, step, 10, 2, -1);
    cov_ref_add(re, im, &s, 10, 2);
    if (step == 0) CHECK_EQ(gdb_cov_state(c), GDB_COV_OPEN);
  }
  CHECK_EQ(gdb_cov_state(c), GDB_COV_DONE);
  CHECK_EQ(gdb_cov_samples(c), 256);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_OK);
  CHECK_EQ(cov_ref_match(c, re, im, 3), 0);
  cov_step(c, &s, 9, 0, 10, 2, -1);
  CHECK_EQ(gdb_cov_samples(c), 256);
  CHECK_EQ(gdb_cov_block(c, block), 64);
  CHECK_EQ(block[0], GDB_ST_OK);
  CHECK_EQ(block[2], 2);
  CHECK_EQ(block[3], 0);
  CHECK_EQ(cov_le(block + 4, 2), 10);
  CHECK_EQ(cov_le(block + 6, 2), 8);
  CHECK_EQ(cov_le(block + 8, 4), 256);
  CHECK_EQ(cov_le(block + 16, 8), re[0]);
  CHECK_EQ(cov_le(block + 56, 8), 0);
  CHECK_EQ(cov_le(block + 40, 8), im[1]);

  /* three frames across the 16-bit wrap, cut by a frame outside the window */
  gdb_cov_arm(c, 10, 2, 3);
  cov_step(c, &s, 0xFFFF, 0, 10, 2, -1);
  CHECK_EQ(gdb_cov_samples(c), 1);
  for (int step = 0; step < 256; step++) cov_step(c, &s, 0, step, 10, 2, -1);
  CHECK_EQ(gdb_cov_samples(c), 257);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_OPEN);
  cov_send(c, &s, 1, 0, 0);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_OPEN);
  cov_send(c, &s, 5, 0, 0);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_DONE);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_OK);
  CHECK_EQ(gdb_cov_block(c, block), 64);
  CHECK_EQ(cov_le(block + 6, 2), 0xFFFF);

  /* a preset that repeats the frame ends the window at 256 N samples */
  gdb_cov_arm(c, 10, 2, 2);
  for (int pass = 0; pass < 2; pass++)
    for (int step = 0; step < 256; step++) cov_step(c, &s, 5, step, 10, 2, -1);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_DONE);
  CHECK_EQ(gdb_cov_samples(c), 512);
  gdb_cov_free(c);
}

/* J = 2 and 16 at both parities and both ends of the range, flags and the
 * map check */
static void test_cov_slots(void)
{
  static cov_beats_t s;
  static long long re[GDB_COV_MAX_PAIRS], im[GDB_COV_MAX_PAIRS];
  static const int cases[][2] = {{0, 2}, {1, 2}, {GDB_NSLOT - 2, 2}, {0, 16}, {33, 16},
                                 {GDB_NSLOT - 16, 16}, {GDB_NSLOT - 17, 16}, {7, 9}};
  unsigned char block[GDB_COV_BLOCK_MAX_BYTES];
  void *c = gdb_cov_new();
  memset(&s, 0, sizeof(s));
  cov_map_all(&s, COV_SUB);
  for (unsigned n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    int first = cases[n][0], slots = cases[n][1];
    int pairs = slots * (slots + 1) / 2;
    memset(re, 0, sizeof(re));
    memset(im, 0, sizeof(im));
    gdb_cov_arm(c, first, slots, 1);
    for (int step = 0; step < 256; step++) {
      cov_fill(&s, 1 << 23);
      cov_step(c, &s, 3, step, first, slots, step % 2 ? GDB_NBEAT - 1 : -1);
      cov_ref_add(re, im, &s, first, slots);
    }
    CHECK(gdb_cov_state(c) == GDB_COV_DONE, "slots %d..%d: window open", first,
          first + slots - 1);
    CHECK(cov_ref_match(c, re, im, pairs) == 0, "slots %d..%d: entries differ", first,
          first + slots - 1);
    CHECK_EQ(gdb_cov_block(c, block), 16 * (1 + pairs));
    CHECK_EQ(block[2], slots);
    CHECK_EQ(cov_le(block + 4, 2), first);
    int bad = 0, k = 0;
    for (int a = 0; a < slots; a++)
      for (int b = a; b < slots; b++, k++) {
        if (a == b && cov_le(block + 16 * (k + 1) + 8, 8) != 0) bad++;
        if (cov_le(block + 16 * (k + 1), 8) != re[k]) bad++;
      }
    CHECK(bad == 0, "slots %d..%d: %d block entries differ", first, first + slots - 1, bad);
  }

  /* degraded per beat, bank and calibration set flags, map check at the
   * first step and after a bank change only: slots 1 to 3 in beats 0 and 1 */
  gdb_cov_arm(c, 1, 3, 1);
  cov_fill(&s, 100);
  s.degraded = 1;
  cov_step(c, &s, 4, 0, 1, 3, -1);
  s.degraded = 0;
  s.map[2] = cov_map(1, COV_SUB + 1);
  cov_step(c, &s, 4, 1, 1, 3, -1);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_OK);
  s.cal = 1;
  cov_step(c, &s, 4, 2, 1, 3, -1);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_OK);
  s.bank = 1;
  cov_step(c, &s, 4, 3, 1, 3, -1);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_MAP_MISMATCH);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_block(c, block), 16 * 7);
  CHECK_EQ(block[0], GDB_ST_ABORTED);
  CHECK_EQ(block[1], 3);
  CHECK_EQ(cov_le(block + 8, 4), 4);
  CHECK_EQ(cov_le(block + 12, 4), 2);

  /* an invalid slot s0 at the first step */
  s.bank = 0;
  s.cal = 0;
  cov_map_all(&s, COV_SUB);
  s.map[1] = cov_map(0, COV_SUB);
  gdb_cov_arm(c, 1, 3, 1);
  cov_step(c, &s, 4, 0, 1, 3, -1);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_MAP_MISMATCH);
  CHECK_EQ(gdb_cov_samples(c), 1);
  gdb_cov_free(c);
}

/* A step is integrated whole or not at all, and a window without one writes
 * zero entries also after an earlier window left sums */
static void test_cov_all_or_nothing(void)
{
  static cov_beats_t s;
  static long long re[GDB_COV_MAX_PAIRS], im[GDB_COV_MAX_PAIRS];
  unsigned char block[GDB_COV_BLOCK_MAX_BYTES];
  void *c = gdb_cov_new();
  memset(&s, 0, sizeof(s));
  cov_map_all(&s, COV_SUB);
  memset(re, 0, sizeof(re));
  memset(im, 0, sizeof(im));
  gdb_cov_arm(c, 33, 16, 4);
  for (int step = 0; step < 3; step++) {
    cov_fill(&s, 1 << 23);
    cov_step(c, &s, 2, step, 33, 16, -1);
    cov_ref_add(re, im, &s, 33, 16);
  }
  cov_fill(&s, 1 << 23);
  cov_step(c, &s, 2, 3, 33, 16, 23);
  CHECK_EQ(gdb_cov_samples(c), 3);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_DONE);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_ABORTED);
  CHECK_EQ(gdb_cov_samples(c), 3);
  CHECK_EQ(cov_ref_match(c, re, im, 136), 0);
  CHECK(re[0] != 0, "no sum to clear");
  cov_send(c, &s, 2, 3, 24);
  CHECK_EQ(gdb_cov_samples(c), 3);

  /* the last named beat arrived: the step stays integrated */
  gdb_cov_arm(c, 33, 16, 4);
  cov_step(c, &s, 2, 0, 33, 16, 24);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_samples(c), 1);

  /* opened, cut before the last named beat: zero entries */
  gdb_cov_arm(c, 33, 16, 4);
  cov_step(c, &s, 2, 0, 33, 16, 24);
  cov_step(c, &s, 2, 0, 33, 16, -1);
  gdb_cov_arm(c, 33, 16, 4);
  cov_step(c, &s, 6, 0, 33, 16, 20);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_block(c, block), 16 * 137);
  CHECK_EQ(block[0], GDB_ST_ABORTED);
  CHECK_EQ(cov_le(block + 6, 2), 6);
  CHECK_EQ(cov_le(block + 8, 4), 0);
  int nonzero = 0;
  for (int b = 16; b < 16 * 137; b++) nonzero += block[b] != 0;
  CHECK_EQ(nonzero, 0);

  /* never opened */
  gdb_cov_arm(c, 2288, 16, 1);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_block(c, block), 16 * 137);
  CHECK_EQ(block[0], GDB_ST_ABORTED);
  CHECK_EQ(cov_le(block + 4, 2), 2288);
  CHECK_EQ(cov_le(block + 8, 4), 0);
  gdb_cov_disable(c);
  CHECK_EQ(gdb_cov_status(c), GDB_ST_ABORTED);
  gdb_cov_free(c);
}

/* 255 frames of full-scale samples stay below 2^63 - 2^55 without wrapping */
static void test_cov_bound(void)
{
  static cov_beats_t s;
  unsigned char block[GDB_COV_BLOCK_MAX_BYTES];
  const long long steps = 255 * 256;
  const long long bound = (long long)((1ULL << 63) - (1ULL << 55));
  const long long full = 1LL << 23;
  void *c = gdb_cov_new();
  memset(&s, 0, sizeof(s));
  cov_map_all(&s, COV_SUB);
  s.i[0] = -(int)full;
  s.q[0] = -(int)full;
  s.i[1] = (int)full - 1;
  s.q[1] = -(int)full;
  gdb_cov_arm(c, 0, 2, 255);
  for (long long m = 0; m < steps; m++) cov_send(c, &s, (unsigned)(m / 256), (int)(m % 256), 0);
  CHECK_EQ(gdb_cov_state(c), GDB_COV_DONE);
  CHECK_EQ(gdb_cov_samples(c), steps);
  CHECK_EQ(gdb_cov_re(c, 0), bound);
  CHECK_EQ(gdb_cov_im(c, 0), 0);
  CHECK_EQ(gdb_cov_re(c, 1), steps * full);
  CHECK_EQ(gdb_cov_im(c, 1), steps * (-full * (full - 1) - full * full));
  CHECK_EQ(gdb_cov_re(c, 2), steps * ((full - 1) * (full - 1) + full * full));
  CHECK(gdb_cov_re(c, 2) <= bound && gdb_cov_re(c, 2) > 0, "diagonal wrapped");
  CHECK(gdb_cov_im(c, 1) >= -bound, "cross term wrapped");
  CHECK_EQ(gdb_cov_block(c, block), 64);
  CHECK_EQ(cov_le(block + 16, 8), bound);
  CHECK_EQ(block[23], 0x7F);
  CHECK_EQ(block[22], 0x80);
  CHECK_EQ(cov_le(block + 40, 8), gdb_cov_im(c, 1));
  gdb_cov_free(c);
}

/* Entry bursts of 16 beats from the address after the header, the remainder
 * last, then the header on its own */
static void test_cov_bursts(void)
{
  static const int cases[][2] = {{2, 2}, {6, 3}, {16, 10}};
  unsigned addr[16], beats[16];
  const unsigned base = 0x00600770u;
  void *c = gdb_cov_new();
  CHECK_EQ(gdb_cov_bursts(c, base, addr, beats, 16), 0);
  for (int n = 0; n < 3; n++) {
    int slots = cases[n][0];
    int pairs = slots * (slots + 1) / 2;
    gdb_cov_arm(c, 100, slots, 1);
    int count = gdb_cov_bursts(c, base, addr, beats, 16);
    CHECK(count == cases[n][1], "J = %d: %d bursts", slots, count);
    int total = 0, bad = 0;
    for (int b = 0; b < count - 1; b++) {
      unsigned want = b < count - 2 ? 16u : (unsigned)(pairs - 16 * (count - 2));
      if (addr[b] != base + 16u + 256u * (unsigned)b || beats[b] != want) bad++;
      if ((addr[b] >> 12) != ((addr[b] + 16u * beats[b] - 1u) >> 12)) bad++;
      total += (int)beats[b];
    }
    CHECK(bad == 0, "J = %d: %d entry bursts wrong", slots, bad);
    CHECK_EQ(total, pairs);
    CHECK_EQ(addr[count - 1], base);
    CHECK_EQ(beats[count - 1], 1);
  }
  CHECK_EQ(beats[8], 8);
  CHECK_EQ(addr[8], base + 16 + 8 * 256);
  CHECK_EQ(gdb_cov_bursts(c, base, addr, beats, 4), 10);
  gdb_cov_free(c);
}

static void test_cov(void)
{
  test_cov_check();
  test_cov_window();
  test_cov_slots();
  test_cov_all_or_nothing();
  test_cov_bound();
  test_cov_bursts();
}

int main(void)
{
  tbl_user = (unsigned *)calloc(3072, sizeof(unsigned));
  tbl_feed = (unsigned *)calloc(24576, sizeof(unsigned));
  test_round_sat();
  test_secded();
  test_fft_a();
  test_fft_s();
  test_fdly();
  test_tile_impulse();
  test_tile_tone();
  test_tile_cmd_ecc();
  test_tile_sat();
  test_tile_cal();
  test_sched();
  test_cut_upstream();
  test_tile_restart();
  test_frame_cut();
  test_cov();
  free(tbl_user);
  free(tbl_feed);
  if (fails) {
    printf("test_model: %d of %d checks FAILED\n", fails, checks);
    return 1;
  }
  printf("test_model: all %d checks passed\n", checks);
  return 0;
}
