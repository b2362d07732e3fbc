/* -----------------------------------------------------------------------------
 * gdb_model_cov.h : covariance estimation reference model
 * -----------------------------------------------------------------------------
 */
#ifndef GDB_MODEL_COV_H
#define GDB_MODEL_COV_H

#ifdef __cplusplus
extern "C" {
#endif

#define GDB_ST_COV_BUSY 0x14

#define GDB_COV_MAX_SLOTS       16
#define GDB_COV_MAX_PAIRS       136
#define GDB_COV_BLOCK_MAX_BYTES 2192

/* Covariance window states */
enum { GDB_COV_IDLE = 0, GDB_COV_ARMED = 1, GDB_COV_OPEN = 2, GDB_COV_DONE = 3 };

void *gdb_cov_new(void);
void gdb_cov_free(void *c);

/* Field checks of a cov descriptor in the order of interface section 3.4, the
 * 4 kB rule included: OK, BAD_FIELD or COV_BUSY (busy = COV_STATUS.COV_BUSY).
 * num_slots is the number of slots of the configuration (2,304 or 576). */
int gdb_cov_check(const unsigned desc[8], int busy, int num_slots);

/* Accepted cov: first slot, J, frames N. The window opens at the next beat of
 * step 0 beat 0. */
void gdb_cov_arm(void *c, int first_slot, int slots, int frames);

/* One beat leaving the cascade adder, in order; same arguments as
 * gdb_mon_beat. */
void gdb_cov_beat(void *c, unsigned tag_lo, unsigned tag_hi,
                  unsigned long long map0, unsigned long long map1, int i0,
                  int q0, int i1, int q1);

/* Clearing ENABLED: an armed or open window ends with ABORTED (a step whose
 * named beats all arrived stays integrated). */
void gdb_cov_disable(void *c);

int gdb_cov_state(void *c);

/* Result block of a finished window, 16 (1 + E) bytes, little endian; returns
 * its length, 0 while the window has not ended. */
int gdb_cov_block(void *c, unsigned char *block);

/* The bursts the memory must see for that block, in order: byte address and
 * beat count of each (entry bursts then the header burst); returns the
 * count. */
int gdb_cov_bursts(void *c, unsigned addr, unsigned *burst_addr,
                   unsigned *burst_beats, int max);

int gdb_cov_status(void *c);
unsigned gdb_cov_samples(void *c);

/* Entry k as two 64-bit values, for reports and unit tests */
long long gdb_cov_re(void *c, int k);
long long gdb_cov_im(void *c, int k);

#ifdef __cplusplus
}
#endif

#endif /* GDB_MODEL_COV_H */
