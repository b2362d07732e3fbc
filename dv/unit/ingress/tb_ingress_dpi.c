/* -----------------------------------------------------------------------------
 * tb_ingress_dpi.c : C model access for the ingress test
 * -----------------------------------------------------------------------------
 */
#include "gdb_model.h"

#define NUM_ELEM 16
#define STEP_SAMPLES 128

#ifdef __cplusplus
extern "C" {
#endif

static void *tile;
static int raw_iq[NUM_ELEM * STEP_SAMPLES * 2];

void ing_model_init(void)
{
  if (tile) gdb_tile_free(tile);
  tile = gdb_tile_new();
  gdb_tile_reset(tile);
}

void ing_model_reg(int offset, int value) { gdb_tile_write_reg(tile, offset, (unsigned)value); }

void ing_model_start(int frame) { gdb_tile_start(tile, (unsigned)frame); }

void ing_model_sample(int elem, int sample, int i, int q)
{
  raw_iq[(elem * STEP_SAMPLES + sample) * 2] = i;
  raw_iq[(elem * STEP_SAMPLES + sample) * 2 + 1] = q;
}

void ing_model_step(void) { gdb_tile_step(tile, raw_iq); }

int ing_model_output(int elem, int sample, int want_q)
{
  int i, q;
  gdb_tile_ingress_sample(tile, elem, sample, &i, &q);
  return want_q ? q : i;
}

long long ing_model_counter(int index) { return (long long)gdb_tile_counter(tile, index); }

#ifdef __cplusplus
}
#endif
