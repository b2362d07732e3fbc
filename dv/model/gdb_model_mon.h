/* -----------------------------------------------------------------------------
 * gdb_model_mon.h : monitor beam and stats block reference model
 * -----------------------------------------------------------------------------
 */
#ifndef GDB_MODEL_MON_H
#define GDB_MODEL_MON_H

#ifdef __cplusplus
extern "C" {
#endif

/* Status codes of the mon result and the stats descriptor */
#define GDB_ST_MON_BUSY     0x10
#define GDB_ST_ABORTED      0x11
#define GDB_ST_MAP_MISMATCH 0x12

#define GDB_MON_BLOCK_BYTES   96
#define GDB_STATS_BLOCK_BYTES 192
#define GDB_STATS_COUNTERS    48

/* Monitor states */
enum { GDB_MON_IDLE = 0, GDB_MON_ARMED = 1, GDB_MON_OPEN = 2, GDB_MON_DONE = 3 };

void *gdb_mon_new(void);
void gdb_mon_free(void *m);

/* Field checks of a mon descriptor in the order of interface section 3.4,
 * a block crossing 4 kB included: returns OK, BAD_FIELD or MON_BUSY (busy =
 * MON_STATUS.MON_BUSY). */
int gdb_mon_check(const unsigned desc[8], int busy);

/* Accepted mon: first slot, user sub-channel, frames N. The window opens at
 * the next beat of step 0 beat 0 given to gdb_mon_beat. */
void gdb_mon_arm(void *m, int first_slot, int sub, int frames);

/* One beat leaving the cascade adder, in order.
 *   tag_lo, tag_hi : cascade TUSER [31:0] and [39:32]
 *   map0, map1     : decoded map data of the even and odd slot as carried by
 *                    the beat ({valid, user_sub, bin, gain}, 36 bits), valid
 *                    taken as clear for an uncorrectable word
 *   i0, q0, i1, q1 : 24-bit cascade output of the even and odd slot */
void gdb_mon_beat(void *m, unsigned tag_lo, unsigned tag_hi,
                  unsigned long long map0, unsigned long long map1, int i0,
                  int q0, int i1, int q1);

/* Clearing ENABLED: an armed or open window ends with ABORTED. */
void gdb_mon_disable(void *m);

int gdb_mon_state(void *m);

/* Result block of a finished window (96 bytes, little endian). Returns 0 when
 * the window has not ended. */
int gdb_mon_block(void *m, unsigned char block[GDB_MON_BLOCK_BYTES]);

/* Accumulated fields for reports: part 0 power, 1 ew_re, 2 ew_im, 3 ns_re,
 * 4 ns_im, as a double; samples and degraded beats. */
double gdb_mon_acc(void *m, int part);
unsigned gdb_mon_samples(void *m);
unsigned gdb_mon_degraded(void *m);
int gdb_mon_status(void *m);
unsigned gdb_mon_first_frame(void *m);

/* Stats block of 48 counters (interface section 3.5). */
void gdb_stats_block(const unsigned counters[GDB_STATS_COUNTERS],
                     unsigned char block[GDB_STATS_BLOCK_BYTES]);

/* Field check of a stats descriptor, a block crossing 4 kB included: OK or
 * BAD_FIELD. */
int gdb_stats_check(const unsigned desc[8]);

/* Counter after a stats with clear whose block write failed: the snapshot is
 * added back, saturating at 2^32 - 1. */
unsigned gdb_stats_restore(unsigned snapshot, unsigned after);

#ifdef __cplusplus
}
#endif

#endif /* GDB_MODEL_MON_H */
