/* ============================================================================
 * zm_regs.h : Zlarin-MIMO registers and memory records
 * ============================================================================ */

#ifndef ZM_REGS_H
#define ZM_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define ZM_REG_ID                 0x000u
#define ZM_REG_VERSION            0x004u
#define ZM_REG_CTRL               0x008u
#define ZM_REG_STATUS             0x00cu
#define ZM_REG_INT_STATUS         0x010u
#define ZM_REG_INT_ENABLE         0x014u
#define ZM_REG_ERR_DETAIL         0x018u
#define ZM_REG_ERR_ADDR_LO        0x01cu
#define ZM_REG_ERR_ADDR_HI        0x020u
#define ZM_REG_UL_RING_BASE_LO    0x040u
#define ZM_REG_UL_RING_BASE_HI    0x044u
#define ZM_REG_UL_RING_SIZE       0x048u
#define ZM_REG_UL_RING_HEAD       0x04cu
#define ZM_REG_UL_RING_TAIL       0x050u
#define ZM_REG_DL_RING_BASE_LO    0x060u
#define ZM_REG_DL_RING_BASE_HI    0x064u
#define ZM_REG_DL_RING_SIZE       0x068u
#define ZM_REG_DL_RING_HEAD       0x06cu
#define ZM_REG_DL_RING_TAIL       0x070u
#define ZM_REG_CPL_RING_BASE_LO   0x080u
#define ZM_REG_CPL_RING_BASE_HI   0x084u
#define ZM_REG_CPL_RING_SIZE      0x088u
#define ZM_REG_CPL_RING_HEAD      0x08cu
#define ZM_REG_CPL_RING_TAIL      0x090u
#define ZM_REG_SPILL_BASE_LO      0x0a0u
#define ZM_REG_SPILL_BASE_HI      0x0a4u
#define ZM_REG_RESID_BOUND        0x0c0u
#define ZM_REG_PIVOT_MIN          0x0c4u
#define ZM_REG_DL_SHARE           0x0c8u
#define ZM_REG_CNT_SLOT_CYCLES    0x100u
#define ZM_REG_CNT_IN_STALL       0x104u
#define ZM_REG_CNT_DROP_SLOTS     0x108u
#define ZM_REG_CNT_UL_JOBS        0x10cu
#define ZM_REG_CNT_DL_JOBS        0x110u

/* Ring register block: BASE_LO, BASE_HI, SIZE, HEAD and TAIL of ring r */
#define ZM_RING_UL                0u
#define ZM_RING_DL                1u
#define ZM_RING_CPL               2u
#define ZM_REG_RING(r, reg)       (0x040u + 0x020u * (r) + (reg))
#define ZM_RING_BASE_LO           0x000u
#define ZM_RING_BASE_HI           0x004u
#define ZM_RING_SIZE              0x008u
#define ZM_RING_HEAD              0x00cu
#define ZM_RING_TAIL              0x010u

/* ----------------------------------------------------------------------------
 * Register fields
 * ---------------------------------------------------------------------------- */
#define ZM_ID_VALUE               0x5a4d494du

#define ZM_VERSION_VERSION_SHIFT  0u
#define ZM_VERSION_VERSION_MASK   0x0000ffffu
#define ZM_VERSION_NUM_ANT_SHIFT  16u
#define ZM_VERSION_NUM_ANT_MASK   0x00ff0000u
#define ZM_VERSION_NUM_LAYER_SHIFT 24u
#define ZM_VERSION_NUM_LAYER_MASK 0xff000000u
#define ZM_VERSION_VALUE          0x0001u

#define ZM_CTRL_ENABLE            0x00000001u
#define ZM_CTRL_FLUSH             0x00000002u
#define ZM_CTRL_ABORT_ALL         0x00000004u
#define ZM_CTRL_ABORT_TAG         0x00000008u
#define ZM_CTRL_TAG_SHIFT         8u
#define ZM_CTRL_TAG_MASK          0x0000ff00u

#define ZM_STATUS_UL_HALTED       0x00000001u
#define ZM_STATUS_DL_HALTED       0x00000002u
#define ZM_STATUS_CPL_HALTED      0x00000004u
#define ZM_STATUS_FLUSH_BUSY      0x00000008u
#define ZM_STATUS_IDLE            0x00000010u

/* INT_STATUS and INT_ENABLE bits */
#define ZM_INT_COMPLETION         0x00000001u
#define ZM_INT_UL_RING_ERR        0x00000002u
#define ZM_INT_DL_RING_ERR        0x00000004u
#define ZM_INT_CPL_RING_ERR       0x00000008u
#define ZM_INT_SLOT_DROP          0x00000010u
#define ZM_INT_INPUT_ERR          0x00000020u
#define ZM_INT_DL_ERR             0x00000040u
#define ZM_INT_FLUSH_DONE         0x00000080u
#define ZM_INT_ALL                0x000000ffu
#define ZM_INT_RING_ERRORS        (ZM_INT_UL_RING_ERR | ZM_INT_DL_RING_ERR | ZM_INT_CPL_RING_ERR)

#define ZM_ERR_DETAIL_RESP_SHIFT  0u
#define ZM_ERR_DETAIL_RESP_MASK   0x00000003u
#define ZM_ERR_DETAIL_SOURCE_SHIFT 2u
#define ZM_ERR_DETAIL_SOURCE_MASK 0x0000001cu
#define ZM_ERR_DETAIL_WRITE       0x00000100u
#define ZM_ERR_DETAIL_VALID       0x80000000u

/* ERR_DETAIL source codes */
#define ZM_SOURCE_UL_RING         0u
#define ZM_SOURCE_DL_RING         1u
#define ZM_SOURCE_CHANNEL         2u
#define ZM_SOURCE_NOISE           3u
#define ZM_SOURCE_SPILL           4u
#define ZM_SOURCE_DL_CHANNEL      5u
#define ZM_SOURCE_WRITE           7u

#define ZM_RING_BASE_LO_MASK      0xffffffc0u
#define ZM_RING_INDEX_MASK        0x0000ffffu
#define ZM_RING_SIZE_MIN          2u
#define ZM_RING_SIZE_MAX          65536u

#define ZM_RESID_BOUND_MASK       0x0000ffffu
#define ZM_RESID_BOUND_RESET      0x0100u
#define ZM_PIVOT_MIN_MASK         0x0000ffffu
#define ZM_PIVOT_MIN_RESET        0x0010u
#define ZM_DL_SHARE_MASK          0x0000000fu
#define ZM_DL_SHARE_RESET         4u

/* ----------------------------------------------------------------------------
 * Memory records (32-bit little-endian words)
 * ---------------------------------------------------------------------------- */
#define ZM_DESC_BYTES             64u
#define ZM_CPL_BYTES              192u

#define ZM_DESC_UL_JOB            0x01u
#define ZM_DESC_UL_EMPTY          0x02u
#define ZM_DESC_DL_JOB            0x11u
#define ZM_DESC_UL_CPL            0x81u
#define ZM_DESC_DL_CPL            0x91u

/* Word 0 of every descriptor and completion record */
#define ZM_W0_TYPE_SHIFT          0u
#define ZM_W0_TYPE_MASK           0x000000ffu
#define ZM_W0_TAG_SHIFT           8u
#define ZM_W0_TAG_MASK            0x0000ff00u
#define ZM_W0_SLOT_SHIFT          16u
#define ZM_W0_SLOT_MASK           0x00ff0000u
#define ZM_W0_LAST_IN_SLOT        0x01000000u
#define ZM_UL_W0_WAVEFORM_DFTS    0x02000000u
#define ZM_UL_W0_INV_NEUMANN      0x04000000u
#define ZM_DL_W0_INV_NEUMANN      0x02000000u
#define ZM_CPL_W0_STATUS_SHIFT    24u
#define ZM_CPL_W0_STATUS_MASK     0xff000000u

/* Word 1 of a job descriptor */
#define ZM_W1_PRB_START_SHIFT     0u
#define ZM_W1_PRB_START_MASK      0x000001ffu
#define ZM_W1_PRB_COUNT_SHIFT     16u
#define ZM_W1_PRB_COUNT_MASK      0x01ff0000u

/* Word 2 of a job descriptor */
#define ZM_W2_NUM_LAYERS_SHIFT    0u
#define ZM_W2_NUM_LAYERS_MASK     0x0000001fu
#define ZM_W2_PASSES_SHIFT        8u
#define ZM_W2_PASSES_MASK         0x00000700u
#define ZM_W2_GRANULE_SHIFT       16u
#define ZM_W2_GRANULE_MASK        0x000f0000u
#define ZM_W2_FACTORS_SHIFT       24u
#define ZM_W2_FACTORS_MASK        0x07000000u

/* Word 3 of an uplink descriptor */
#define ZM_UL_W3_SYMBOL_MASK_SHIFT 0u
#define ZM_UL_W3_SYMBOL_MASK_MASK 0x00003fffu
#define ZM_UL_W3_CHAN_EXP_SHIFT   16u
#define ZM_UL_W3_CHAN_EXP_MASK    0x00ff0000u

/* Word 3 of a downlink descriptor */
#define ZM_DL_W3_ALPHA_MANT_SHIFT 0u
#define ZM_DL_W3_ALPHA_MANT_MASK  0x0000ffffu
#define ZM_DL_W3_ALPHA_EXP_SHIFT  16u
#define ZM_DL_W3_ALPHA_EXP_MASK   0x00ff0000u
#define ZM_DL_W3_CHAN_EXP_SHIFT   24u
#define ZM_DL_W3_CHAN_EXP_MASK    0xff000000u

/* Completion record words 1 and 2 */
#define ZM_CPL_W1_SINGULAR_SHIFT  0u
#define ZM_CPL_W1_SINGULAR_MASK   0x0000ffffu
#define ZM_CPL_W1_RESIDUAL_SHIFT  16u
#define ZM_CPL_W1_RESIDUAL_MASK   0xffff0000u
#define ZM_CPL_W2_PASSES_SHIFT    0u
#define ZM_CPL_W2_PASSES_MASK     0x00000007u
#define ZM_CPL_W2_FALLBACK_SHIFT  16u
#define ZM_CPL_W2_FALLBACK_MASK   0xffff0000u

/* Status codes of a completion record */
#define ZM_ST_OK                  0x00u
#define ZM_ST_ABORTED             0x01u
#define ZM_ST_SLOT_MISSING        0x02u
#define ZM_ST_INPUT_ERROR         0x03u
#define ZM_ST_AXI_ERROR           0x04u
#define ZM_ST_REJ_TYPE            0x10u
#define ZM_ST_REJ_PRB             0x11u
#define ZM_ST_REJ_LAYERS          0x12u
#define ZM_ST_REJ_PASSES          0x13u
#define ZM_ST_REJ_GRANULE         0x14u
#define ZM_ST_REJ_MOD             0x15u
#define ZM_ST_REJ_OVERLAP         0x16u
#define ZM_ST_REJ_LAST            0x17u
#define ZM_ST_REJ_JOB_COUNT       0x18u
#define ZM_ST_REJ_DUPLICATE       0x19u
#define ZM_ST_REJ_FACTORS         0x1au
#define ZM_ST_REJ_SLOT_DONE       0x1bu

/* Per-layer 16-bit and 4-bit fields: layer l of a packed array of words */
#define ZM_FIELD16(words, l)      (((words)[(l) / 2u] >> (16u * ((l) % 2u))) & 0xffffu)
#define ZM_KAPPA_EXP(field)       (((field) >> 11) & 0x1fu)
#define ZM_KAPPA_MANT(field)      ((field) & 0x7ffu)
#define ZM_FIELD4(words, l)       (((words)[(l) / 8u] >> (4u * ((l) % 8u))) & 0xfu)

typedef struct {
  uint32_t w0;                /* type, tag, slot_num, flags */
  uint32_t prb;               /* prb_start, prb_count */
  uint32_t config;            /* num_layers, passes, granule, neumann_factors */
  uint32_t symbols;           /* symbol_mask, chan_exp */
  uint32_t modulation[2];     /* bits per symbol of layer l, ZM_FIELD4 */
  uint32_t chan_addr_lo;
  uint32_t chan_addr_hi;
  uint32_t noise_addr_lo;
  uint32_t noise_addr_hi;
  uint32_t reserved[6];
} zm_ul_desc_t;

typedef struct {
  uint32_t w0;                /* type, tag, slot_num, flags */
  uint32_t prb;               /* prb_start, prb_count */
  uint32_t config;            /* num_layers, neumann_factors */
  uint32_t alpha;             /* alpha_mant, alpha_exp, chan_exp */
  uint32_t layer_power[8];    /* unsigned Q2.14 of layer l, ZM_FIELD16 */
  uint32_t chan_addr_lo;
  uint32_t chan_addr_hi;
  uint32_t reserved[2];
} zm_dl_desc_t;

typedef struct {
  uint32_t w0;                /* type, tag, slot_num, status */
  uint32_t counts;            /* singular_count, residual_count */
  uint32_t passes;            /* passes_done, fallback_count */
  uint32_t reserved0;
  uint32_t delta[8];          /* unsigned Q0.16 of layer l, ZM_FIELD16 */
  uint32_t kappa[8];          /* (2048 + M) 2^(E - 11), E bits 15:11, M bits 10:0 */
  uint32_t gamma[8];          /* unsigned Q2.14 */
  uint32_t sinr_log2[8];      /* signed, 256 x log2 */
  uint32_t reserved1[12];
} zm_cpl_rec_t;

#define ZM_STATIC_ASSERT(cond, name) typedef char zm_static_assert_##name[(cond) ? 1 : -1]

ZM_STATIC_ASSERT(sizeof(zm_ul_desc_t) == ZM_DESC_BYTES, ul_desc_size);
ZM_STATIC_ASSERT(sizeof(zm_dl_desc_t) == ZM_DESC_BYTES, dl_desc_size);
ZM_STATIC_ASSERT(sizeof(zm_cpl_rec_t) == ZM_CPL_BYTES, cpl_rec_size);

#endif
