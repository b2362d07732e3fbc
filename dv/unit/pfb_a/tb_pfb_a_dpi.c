/* -----------------------------------------------------------------------------
 * tb_pfb_a_dpi.c : C model access for the analysis filter test
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"

#define NUM_ELEM 16
#define STEP_SAMPLES 128
#define USER_COEFS 3072

#ifdef __cplusplus
extern "C" {
#endif

static void *tile;
static unsigned coef_table[USER_COEFS];
static int raw_iq[NUM_ELEM * STEP_SAMPLES * 2];

void pfba_model_init(void)
{
  if (tile) gdb_tile_free(tile);
  tile = gdb_tile_new();
  gdb_tile_reset(tile);
}

void pfba_model_coef(int n, int value)
{
  if (n >= 0 && n < USER_COEFS) coef_table[n] = (unsigned)value & 0x3FFFFu;
}

/* pfb load side=user, returns the status code */
int pfba_model_load(void)
{
  unsigned desc[8] = {0x02u, 0u, 0x1000u, 0u, 0u, 0u, 0u, 0u};
  return gdb_tile_cmd(tile, desc, coef_table, USER_COEFS, 0);
}

void pfba_model_start(int frame) { gdb_tile_start(tile, (unsigned)frame); }

void pfba_model_sample(int elem, int sample, int i, int q)
{
  raw_iq[(elem * STEP_SAMPLES + sample) * 2] = i;
  raw_iq[(elem * STEP_SAMPLES + sample) * 2 + 1] = q;
}

void pfba_model_step(void) { gdb_tile_step(tile, raw_iq); }

int pfba_model_ingress(int elem, int sample, int want_q)
{
  int i, q;
  gdb_tile_ingress_sample(tile, elem, sample, &i, &q);
  return want_q ? q : i;
}

int pfba_model_branch(int elem, int branch, int want_q)
{
  int i, q;
  gdb_tile_pfb_sample(tile, elem, branch, &i, &q);
  return want_q ? q : i;
}

unsigned long long pfba_model_counter(int index) { return gdb_tile_counter(tile, index); }

#ifdef __cplusplus
}
#endif
