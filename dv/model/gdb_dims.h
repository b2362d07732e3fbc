/* -----------------------------------------------------------------------------
 * gdb_dims.h : tile dimensions of the reference model
 * -----------------------------------------------------------------------------
 */
#ifndef GDB_DIMS_H
#define GDB_DIMS_H

/* Same values as gdb_pkg; GDB_REDUCED selects the layout configuration */
#ifdef GDB_REDUCED
#define GDB_NE          4    /* elements */
#define GDB_NSLOT       576  /* slots */
#define GDB_NTRAF       512  /* traffic slots */
#define GDB_USER_K      64   /* analysis channels */
#define GDB_USER_TAPS   4
#define GDB_FEED_K      512  /* feeder bins */
#define GDB_FEED_TAPS   4
#define GDB_SKEW        16   /* skew FIFO beats beyond the jitter room */
#define GDB_MAX_OFFSET  80
#define GDB_FFT_A_STAGES 6
#define GDB_FFT_S_STAGES 9
#define GDB_BEAT_W      9
#define GDB_SLOT_W      10
#define GDB_OFFSET_W    7
#define GDB_SUB_W       6
#else
#define GDB_NE          16
#define GDB_NSLOT       2304
#define GDB_NTRAF       2048
#define GDB_USER_K      256
#define GDB_USER_TAPS   12
#define GDB_FEED_K      2048
#define GDB_FEED_TAPS   12
#define GDB_SKEW        64
#define GDB_MAX_OFFSET  320
#define GDB_FFT_A_STAGES 8
#define GDB_FFT_S_STAGES 11
#define GDB_BEAT_W      11
#define GDB_SLOT_W      12
#define GDB_OFFSET_W    9
#define GDB_SUB_W       8
#endif

#define GDB_NBEAT       (GDB_NSLOT / 2)
#define GDB_NTRAF_BEAT  (GDB_NTRAF / 2)
#define GDB_USER_M      (GDB_USER_K / 2)
#define GDB_STEP_CYCLES (10 * GDB_USER_M)
#define GDB_FEED_HOP    (GDB_FEED_K / 2)
#define GDB_USER_COEFS  (GDB_USER_K * GDB_USER_TAPS)
#define GDB_FEED_COEFS  (GDB_FEED_K * GDB_FEED_TAPS)
#define GDB_FEED_PRODS  (2 * GDB_FEED_TAPS)
#define GDB_CSC_FIFO    (GDB_SKEW + 16)
#define GDB_CSC_WAIT    (GDB_CSC_FIFO - 1) /* local wait and full mark, beats */
#define GDB_CSC_GAP_WINDOW (2 * (GDB_STEP_CYCLES - GDB_NBEAT)) /* upstream between steps */
#define GDB_WLOAD_WORDS 16   /* weight words per slot in a wload table */
#define GDB_HOP_W       9    /* HOP_LATENCY field, in both configurations */
#define GDB_STEPS       256  /* steps per frame */

/* Upper word of a cascade tag: beat bits above 8, then bank, swap, swap
 * bank, degraded and cal */
#define GDB_TAG_HI_BANK (GDB_BEAT_W - 8)
#define GDB_TAG_HI_CAL  (GDB_TAG_HI_BANK + 4)
#define GDB_TAG_HI_MASK ((1u << (GDB_TAG_HI_BANK + 5)) - 1u)

#endif
