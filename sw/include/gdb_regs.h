/* -----------------------------------------------------------------------------
 * gdb_regs.h : Goderich-DBF registers, commands and descriptors
 * -------------------------------------------------------------------------- */

#ifndef GDB_REGS_H
#define GDB_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define GDB_REG_ID                 0x000u
#define GDB_REG_VERSION            0x004u
#define GDB_REG_CTRL               0x008u
#define GDB_REG_STATUS             0x00Cu
#define GDB_REG_RING_BASE          0x010u
#define GDB_REG_RING_SIZE          0x014u
#define GDB_REG_RING_PROD          0x018u
#define GDB_REG_RING_CONS          0x01Cu
#define GDB_REG_IRQ_STATUS         0x020u
#define GDB_REG_IRQ_ENABLE         0x024u
#define GDB_REG_FRAME_COUNT        0x028u
#define GDB_REG_FRAME_PRESET       0x02Cu
#define GDB_REG_COMMIT_STATUS      0x030u
#define GDB_REG_COMMIT_FRAME       0x034u
#define GDB_REG_CHAIN              0x038u
#define GDB_REG_HOP_LATENCY        0x03Cu
#define GDB_REG_FFT_A_SCALE        0x040u
#define GDB_REG_FFT_S_SCALE        0x044u
#define GDB_REG_LANE_ENABLE        0x048u
#define GDB_REG_ECC_INJECT         0x04Cu
#define GDB_REG_BANK_VALID         0x050u
#define GDB_REG_WGT_ERR_LOG        0x054u
#define GDB_REG_MAP_ERR_LOG        0x058u
#define GDB_REG_RING_ERR_ADDR      0x05Cu
#define GDB_REG_MON_STATUS         0x060u
#define GDB_REG_SCRUB_CTRL         0x064u
#define GDB_REG_SCRUB_ERR_LOG      0x068u
#define GDB_REG_CAL_FRAME          0x06Cu
#define GDB_REG_CAL_ADOPT          0x070u
#define GDB_REG_CAL_STATUS         0x074u
#define GDB_REG_COV_STATUS         0x078u
#define GDB_REG_ELEM_GAIN(e)       (0x080u + 4u * (uint32_t)(e))
#define GDB_REG_ELEM_DELAY(e)      (0x0C0u + 4u * (uint32_t)(e))
#define GDB_REG_COUNTER(i)         (0x100u + 4u * (uint32_t)(i))
#define GDB_REG_ELEM_FDELAY(e)     (0x1C0u + 4u * (uint32_t)(e))

#define GDB_NUM_ELEM               16u
#define GDB_NUM_COUNTERS_REG       48u

/* Reset values */
#define GDB_ID_VALUE               0x47444246u
#define GDB_VERSION_VALUE          0x00010000u
#define GDB_CHAIN_RESET            0x00000210u
#define GDB_FFT_A_SCALE_RESET      0x000000FFu
#define GDB_FFT_S_SCALE_RESET      0x00000007u
#define GDB_LANE_ENABLE_RESET      0x0000FFFFu
#define GDB_BANK_VALID_RESET       0x00000003u
#define GDB_ELEM_GAIN_RESET        0x00004000u
#define GDB_SCRUB_CTRL_RESET       0x00000001u

/* -----------------------------------------------------------------------------
 * Register fields
 * -------------------------------------------------------------------------- */
#define GDB_VERSION_MAJOR(v)       (((v) >> 16) & 0xFFFFu)
#define GDB_VERSION_MINOR(v)       ((v) & 0xFFFFu)

#define GDB_CTRL_ENABLE            (1u << 0)
#define GDB_CTRL_PRESET_ARM        (1u << 1)
#define GDB_CTRL_CNT_CLEAR         (1u << 2)

#define GDB_STATUS_ENABLED         (1u << 0)
#define GDB_STATUS_READY           (1u << 1)
#define GDB_STATUS_CMD_BUSY        (1u << 2)
#define GDB_STATUS_COMMIT_PENDING  (1u << 3)
#define GDB_STATUS_ACTIVE_BANK     (1u << 4)
#define GDB_STATUS_ACQUIRED        (1u << 5)
#define GDB_STATUS_PRESET_PENDING  (1u << 6)

#define GDB_RING_BASE_MASK         0xFFFFFFE0u
#define GDB_RING_INDEX_MASK        0x0000FFFFu

#define GDB_IRQ_CMD_DONE           (1u << 0)
#define GDB_IRQ_CMD_ERROR          (1u << 1)
#define GDB_IRQ_COMMIT_DONE        (1u << 2)
#define GDB_IRQ_COMMIT_CANCEL      (1u << 3)
#define GDB_IRQ_WGT_DED            (1u << 4)
#define GDB_IRQ_MAP_DED            (1u << 5)
#define GDB_IRQ_RING_ERROR         (1u << 6)
#define GDB_IRQ_CASC_ERROR         (1u << 7)
#define GDB_IRQ_FEED_DROP          (1u << 8)
#define GDB_IRQ_MON_DONE           (1u << 9)
#define GDB_IRQ_SCRUB_DED          (1u << 10)
#define GDB_IRQ_CAL_DONE           (1u << 11)
#define GDB_IRQ_CAL_ERROR          (1u << 12)
#define GDB_IRQ_COV_DONE           (1u << 13)
#define GDB_IRQ_ALL                0x00003FFFu

#define GDB_COMMIT_STATUS_CODE(v)  ((v) & 0xFFu)
#define GDB_COMMIT_STATUS_PENDING  (1u << 8)
#define GDB_COMMIT_STATUS_BANK     (1u << 9)
#define GDB_COMMIT_STATUS_APPLIED  (1u << 10)

#define GDB_CHAIN_POSITION(v)      ((v) & 0x7u)
#define GDB_CHAIN_LENGTH(v)        (((v) >> 4) & 0xFu)
#define GDB_CHAIN_ROLE(v)          (((v) >> 8) & 0x3u)
#define GDB_CHAIN_OFFSET(v)        (((v) >> 16) & 0x1FFu)

#define GDB_HOP_LATENCY_MASK       0x000001FFu
#define GDB_FFT_A_SCALE_MASK       0x000000FFu
#define GDB_FFT_S_SCALE_MASK       0x000007FFu
#define GDB_LANE_ENABLE_MASK       0x0000FFFFu

#define GDB_ECC_BIT_A(b)           ((uint32_t)(b) & 0x3Fu)
#define GDB_ECC_BIT_B(b)           (((uint32_t)(b) & 0x3Fu) << 8)
#define GDB_ECC_FLIP_A             (1u << 16)
#define GDB_ECC_FLIP_B             (1u << 17)
#define GDB_ECC_WEIGHTS            (1u << 20)
#define GDB_ECC_MAPS               (1u << 21)
#define GDB_ECC_SHADOW             (1u << 22)

#define GDB_BANK_VALID_MASK        0x00000003u

#define GDB_ERR_LOG_SLOT(v)        ((v) & 0xFFFu)
#define GDB_ERR_LOG_ELEM(v)        (((v) >> 12) & 0xFu)
#define GDB_ERR_LOG_BANK(v)        (((v) >> 16) & 0x1u)
#define GDB_ERR_LOG_VALID          (1u << 31)

#define GDB_MON_STATUS_CODE(v)     ((v) & 0xFFu)
#define GDB_MON_STATUS_BUSY        (1u << 8)

#define GDB_SCRUB_CTRL_ENABLE      (1u << 0)
#define GDB_SCRUB_CTRL_GAP(g)      (((uint32_t)(g) & 0xFFu) << 8)
#define GDB_SCRUB_CTRL_GAP_OF(v)   (((v) >> 8) & 0xFFu)

#define GDB_SCRUB_LOG_SLOT(v)      ((v) & 0xFFFu)
#define GDB_SCRUB_LOG_ELEM(v)      (((v) >> 12) & 0xFu)
#define GDB_SCRUB_LOG_BANK(v)      (((v) >> 16) & 0x1u)
#define GDB_SCRUB_LOG_KIND(v)      (((v) >> 17) & 0x3u)
#define GDB_SCRUB_LOG_VALID        (1u << 31)
#define GDB_SCRUB_KIND_WEIGHT      0u
#define GDB_SCRUB_KIND_MAP         1u
#define GDB_SCRUB_KIND_SHADOW      2u

#define GDB_CAL_ADOPT_NEXT         (1u << 0)
#define GDB_CAL_STATUS_CODE(v)     ((v) & 0xFFu)
#define GDB_CAL_STATUS_PENDING     (1u << 8)
#define GDB_CAL_STATUS_ACTIVE_SET  (1u << 9)
#define GDB_CAL_STATUS_IN_FLIGHT   (1u << 10)

#define GDB_COV_STATUS_CODE(v)     ((v) & 0xFFu)
#define GDB_COV_STATUS_BUSY        (1u << 8)

#define GDB_ELEM_GAIN(i, q)        (((uint32_t)(uint16_t)(q) << 16) | (uint16_t)(i))
#define GDB_ELEM_GAIN_I(v)         ((v) & 0xFFFFu)
#define GDB_ELEM_GAIN_Q(v)         (((v) >> 16) & 0xFFFFu)
#define GDB_ELEM_DELAY_MASK        0x0000007Fu
#define GDB_ELEM_DELAY_MAX         64u
#define GDB_ELEM_FDELAY_MASK       0x000001FFu
#define GDB_ELEM_FDELAY(d)         ((uint32_t)(d) & 0x1FFu)
#define GDB_ELEM_FDELAY_MIN        (-256)
#define GDB_ELEM_FDELAY_MAX        255

/* -----------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
#define GDB_CNT_CLIP(e)            (e)
#define GDB_CNT_ING_GAIN_SAT       16u
#define GDB_CNT_ING_MISALIGN       17u
#define GDB_CNT_ING_OVERFLOW       18u
#define GDB_CNT_PFB_A_SAT          19u
#define GDB_CNT_FFT_A_SAT          20u
#define GDB_CNT_BFM_SAT            21u
#define GDB_CNT_WGT_SEC            22u
#define GDB_CNT_WGT_DED            23u
#define GDB_CNT_MAP_SEC            24u
#define GDB_CNT_MAP_DED            25u
#define GDB_CNT_CSC_SAT            26u
#define GDB_CNT_CSC_TAG_ERR        27u
#define GDB_CNT_CSC_BANK_ERR       28u
#define GDB_CNT_CSC_BEAT_ERR       29u
#define GDB_CNT_CSC_SKEW_OVF       30u
#define GDB_CNT_CSC_ALONE          31u
#define GDB_CNT_CSC_STEP_DROP      32u
#define GDB_CNT_CSC_DEGRADED       33u
#define GDB_CNT_SW_SAT             34u
#define GDB_CNT_FFT_S_SAT          35u
#define GDB_CNT_PFB_S_SAT          36u
#define GDB_CNT_FEED_DROP          37u
#define GDB_CNT_CMD_REFUSED        38u
#define GDB_CNT_CMD_LATE           39u
#define GDB_CNT_CMD_CANCELLED      40u
#define GDB_CNT_CMD_MISSED         41u
#define GDB_CNT_SHADOW_SEC         42u
#define GDB_CNT_SHADOW_DED         43u
#define GDB_CNT_SCRUB_SEC          44u
#define GDB_CNT_SCRUB_DED          45u
#define GDB_CNT_FDLY_SAT           46u
#define GDB_CNT_CSC_CAL_ERR        47u

/* -----------------------------------------------------------------------------
 * Command descriptor: eight little-endian words, word 7 the status word
 * -------------------------------------------------------------------------- */
#define GDB_DESC_WORDS             8u
#define GDB_DESC_BYTES             32u

typedef struct {
  uint32_t word[GDB_DESC_WORDS];
} gdb_desc_t;

#define GDB_OP_CHAIN               0x01u
#define GDB_OP_PFB_LOAD            0x02u
#define GDB_OP_WLOAD               0x03u
#define GDB_OP_MAP                 0x04u
#define GDB_OP_COMMIT              0x05u
#define GDB_OP_MON                 0x06u
#define GDB_OP_STATS               0x07u
#define GDB_OP_COV                 0x08u

/* Word 7 as written back */
#define GDB_DESC_STATUS(w)         ((w) & 0xFFu)
#define GDB_DESC_DETAIL(w)         (((w) >> 16) & 0xFFFFu)

#define GDB_ST_PENDING             0x00u
#define GDB_ST_OK                  0x01u
#define GDB_ST_BAD_OPCODE          0x02u
#define GDB_ST_BAD_FIELD           0x03u
#define GDB_ST_ENABLED             0x04u
#define GDB_ST_BANK_BUSY           0x05u
#define GDB_ST_BIN_OWNED           0x06u
#define GDB_ST_BUS_ERROR           0x07u
#define GDB_ST_COMMIT_BUSY         0x08u
#define GDB_ST_BANK_ACTIVE         0x09u
#define GDB_ST_LATE                0x0Au
#define GDB_ST_BANK_INVALID        0x0Bu
#define GDB_ST_SHADOW_ECC          0x0Cu
#define GDB_ST_UNSUPPORTED         0x0Du
#define GDB_ST_RING_ERROR          0x0Eu
#define GDB_ST_CANCELLED           0x0Fu
#define GDB_ST_MON_BUSY            0x10u
#define GDB_ST_ABORTED             0x11u
#define GDB_ST_MAP_MISMATCH        0x12u
#define GDB_ST_CAL_BUSY            0x13u
#define GDB_ST_COV_BUSY            0x14u

#define GDB_ROLE_HEAD              0u
#define GDB_ROLE_MID               1u
#define GDB_ROLE_TAIL              2u

#define GDB_NUM_SLOTS              2304u
#define GDB_NUM_TRAFFIC_SLOTS      2048u
#define GDB_NUM_BINS               2048u
#define GDB_USER_COEFS             3072u
#define GDB_FEED_COEFS             24576u
#define GDB_WLOAD_BYTES_PER_SLOT   64u
#define GDB_MAX_TILES              7u
#define GDB_MAX_OFFSET             320u
#define GDB_MON_LAST_FIRST_SLOT    2301u

/* Result blocks, one burst each, 16-byte aligned and inside one 4 kB page */
#define GDB_RESULT_ALIGN           16u
#define GDB_MON_BLOCK_BYTES        96u
#define GDB_STATS_BLOCK_BYTES      192u

/* cov block: a header beat, then J (J + 1) / 2 entry beats in row order */
#define GDB_COV_MIN_SLOTS          2u
#define GDB_COV_MAX_SLOTS          16u
#define GDB_COV_MAX_FRAMES         255u
#define GDB_COV_MAX_PAIRS          136u
#define GDB_COV_BURST_BEATS        16u
#define GDB_COV_PAIRS(j)           ((j) * ((j) + 1u) / 2u)
#define GDB_COV_BLOCK_BYTES(j)     (16u * (1u + GDB_COV_PAIRS(j)))
#define GDB_COV_BLOCK_MAX_BYTES    2192u
#define GDB_COV_ENTRY_OFFSET(k)    (16u * ((k) + 1u))

typedef struct {
  uint8_t  status;
  uint8_t  flags;
  uint16_t pad0;
  uint16_t first_frame;
  uint16_t pad1;
  uint32_t samples;
  uint32_t degraded;
  uint32_t power[4];
  uint32_t ew_re[4];
  uint32_t ew_im[4];
  uint32_t ns_re[4];
  uint32_t ns_im[4];
} gdb_mon_block_t;

#define GDB_MON_FLAG_BANK_CHANGED  (1u << 0)

typedef struct {
  uint8_t  status;
  uint8_t  flags;
  uint8_t  slots;
  uint8_t  pad0;
  uint16_t first_slot;
  uint16_t first_frame;
  uint32_t samples;
  uint32_t degraded;
} gdb_cov_header_t;

typedef struct {
  int64_t re;
  int64_t im;
} gdb_cov_entry_t;

#define GDB_COV_FLAG_BANK_CHANGED            (1u << 0)
#define GDB_COV_FLAG_CALIBRATION_SET_CHANGED (1u << 1)

typedef struct {
  uint32_t counter[GDB_NUM_COUNTERS_REG];
} gdb_stats_block_t;

/* Word layouts per command (unused words and bits are zero) */
static inline gdb_desc_t gdb_desc_chain(uint32_t position, uint32_t length, uint32_t role)
{
  gdb_desc_t d = {{GDB_OP_CHAIN, position & 0x7u, length & 0xFu, role & 0x3u, 0, 0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_pfb_load(uint32_t feeder_side, uint32_t table_addr)
{
  gdb_desc_t d = {{GDB_OP_PFB_LOAD, feeder_side & 0x1u, table_addr, 0, 0, 0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_wload(uint32_t bank, uint32_t first_slot, uint32_t count,
                                        uint32_t table_addr)
{
  gdb_desc_t d = {{GDB_OP_WLOAD, bank & 0x1u, first_slot & 0xFFFu, count & 0x1FFFu, table_addr,
                   0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_map(uint32_t bank, uint32_t slot, uint32_t user_sub,
                                      uint32_t feeder_bin, uint32_t gain, uint32_t valid)
{
  gdb_desc_t d = {{GDB_OP_MAP, bank & 0x1u, slot & 0xFFFu, user_sub & 0xFFu,
                   feeder_bin & 0x7FFu, gain & 0xFFFFu, valid & 0x1u, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_commit(uint32_t bank, uint32_t frame)
{
  gdb_desc_t d = {{GDB_OP_COMMIT, bank & 0x1u, frame, 0, 0, 0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_mon(uint32_t first_slot, uint32_t sub, uint32_t frames,
                                      uint32_t result_addr)
{
  gdb_desc_t d = {{GDB_OP_MON, first_slot & 0xFFFu, sub & 0xFFu, frames & 0xFFFFu, result_addr,
                   0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_cov(uint32_t first_slot, uint32_t last_slot, uint32_t frames,
                                      uint32_t result_addr)
{
  gdb_desc_t d = {{GDB_OP_COV, first_slot & 0xFFFu, last_slot & 0xFFFu, frames & 0xFFu,
                   result_addr, 0, 0, 0}};
  return d;
}

static inline gdb_desc_t gdb_desc_stats(uint32_t result_addr, uint32_t clear)
{
  gdb_desc_t d = {{GDB_OP_STATS, result_addr, clear & 0x1u, 0, 0, 0, 0, 0}};
  return d;
}

#endif /* GDB_REGS_H */
