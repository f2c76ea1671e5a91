// ============================================================================
// zm_dma_tb_header.cpp : register header values for the testbench
// ============================================================================

#include <cstdint>
#include <cstring>

#include "../../../sw/zm_regs.h"

namespace {

// Register offsets in the order of the package constants
const uint32_t kRegs[] = {
  ZM_REG_ID,              ZM_REG_VERSION,         ZM_REG_CTRL,
  ZM_REG_STATUS,          ZM_REG_INT_STATUS,      ZM_REG_INT_ENABLE,
  ZM_REG_ERR_DETAIL,      ZM_REG_ERR_ADDR_LO,     ZM_REG_ERR_ADDR_HI,
  ZM_REG_UL_RING_BASE_LO, ZM_REG_UL_RING_BASE_HI, ZM_REG_UL_RING_SIZE,
  ZM_REG_UL_RING_HEAD,    ZM_REG_UL_RING_TAIL,    ZM_REG_DL_RING_BASE_LO,
  ZM_REG_DL_RING_BASE_HI, ZM_REG_DL_RING_SIZE,    ZM_REG_DL_RING_HEAD,
  ZM_REG_DL_RING_TAIL,    ZM_REG_CPL_RING_BASE_LO, ZM_REG_CPL_RING_BASE_HI,
  ZM_REG_CPL_RING_SIZE,   ZM_REG_CPL_RING_HEAD,   ZM_REG_CPL_RING_TAIL,
  ZM_REG_SPILL_BASE_LO,   ZM_REG_SPILL_BASE_HI,   ZM_REG_RESID_BOUND,
  ZM_REG_PIVOT_MIN,       ZM_REG_DL_SHARE,        ZM_REG_CNT_SLOT_CYCLES,
  ZM_REG_CNT_IN_STALL,    ZM_REG_CNT_DROP_SLOTS,  ZM_REG_CNT_UL_JOBS,
  ZM_REG_CNT_DL_JOBS,
  ZM_REG_RING(ZM_RING_UL, ZM_RING_TAIL), ZM_REG_RING(ZM_RING_DL, ZM_RING_HEAD),
  ZM_REG_RING(ZM_RING_CPL, ZM_RING_BASE_HI)};

const uint32_t kInts[] = {
  ZM_INT_COMPLETION, ZM_INT_UL_RING_ERR, ZM_INT_DL_RING_ERR, ZM_INT_CPL_RING_ERR,
  ZM_INT_SLOT_DROP,  ZM_INT_INPUT_ERR,   ZM_INT_DL_ERR,      ZM_INT_FLUSH_DONE};

const uint32_t kStatus[] = {
  ZM_ST_OK,          ZM_ST_ABORTED,       ZM_ST_SLOT_MISSING,  ZM_ST_INPUT_ERROR,
  ZM_ST_AXI_ERROR,   ZM_ST_REJ_TYPE,      ZM_ST_REJ_PRB,       ZM_ST_REJ_LAYERS,
  ZM_ST_REJ_PASSES,  ZM_ST_REJ_GRANULE,   ZM_ST_REJ_MOD,       ZM_ST_REJ_OVERLAP,
  ZM_ST_REJ_LAST,    ZM_ST_REJ_JOB_COUNT, ZM_ST_REJ_DUPLICATE, ZM_ST_REJ_FACTORS,
  ZM_ST_REJ_SLOT_DONE};

// Record with one field set to all ones through the header's own names
template <typename T>
void fill(T* record, int field);

template <>
void fill(zm_ul_desc_t* d, int field) {
  switch (field) {
    case 0:  d->w0 = ZM_W0_TYPE_MASK; break;
    case 1:  d->w0 = ZM_W0_TAG_MASK; break;
    case 2:  d->w0 = ZM_W0_SLOT_MASK; break;
    case 3:  d->w0 = ZM_W0_LAST_IN_SLOT; break;
    case 4:  d->w0 = ZM_UL_W0_WAVEFORM_DFTS; break;
    case 5:  d->w0 = ZM_UL_W0_INV_NEUMANN; break;
    case 6:  d->prb = ZM_W1_PRB_START_MASK; break;
    case 7:  d->prb = ZM_W1_PRB_COUNT_MASK; break;
    case 8:  d->config = ZM_W2_NUM_LAYERS_MASK; break;
    case 9:  d->config = ZM_W2_PASSES_MASK; break;
    case 10: d->config = ZM_W2_GRANULE_MASK; break;
    case 11: d->config = ZM_W2_FACTORS_MASK; break;
    case 12: d->symbols = ZM_UL_W3_SYMBOL_MASK_MASK; break;
    case 13: d->symbols = ZM_UL_W3_CHAN_EXP_MASK; break;
    case 14: d->modulation[0] = d->modulation[1] = 0xffffffffu; break;
    case 15: d->chan_addr_lo = d->chan_addr_hi = 0xffffffffu; break;
    case 16: d->noise_addr_lo = d->noise_addr_hi = 0xffffffffu; break;
    default: break;
  }
}

template <>
void fill(zm_dl_desc_t* d, int field) {
  switch (field) {
    case 0:  d->w0 = ZM_W0_TYPE_MASK; break;
    case 1:  d->w0 = ZM_W0_TAG_MASK; break;
    case 2:  d->w0 = ZM_W0_SLOT_MASK; break;
    case 3:  d->w0 = ZM_W0_LAST_IN_SLOT; break;
    case 4:  d->w0 = ZM_DL_W0_INV_NEUMANN; break;
    case 5:  d->prb = ZM_W1_PRB_START_MASK; break;
    case 6:  d->prb = ZM_W1_PRB_COUNT_MASK; break;
    case 7:  d->config = ZM_W2_NUM_LAYERS_MASK; break;
    case 8:  d->config = ZM_W2_FACTORS_MASK; break;
    case 9:  d->alpha = ZM_DL_W3_ALPHA_MANT_MASK; break;
    case 10: d->alpha = ZM_DL_W3_ALPHA_EXP_MASK; break;
    case 11: d->alpha = ZM_DL_W3_CHAN_EXP_MASK; break;
    case 12: std::memset(d->layer_power, 0xff, sizeof d->layer_power); break;
    case 13: d->chan_addr_lo = d->chan_addr_hi = 0xffffffffu; break;
    default: break;
  }
}

template <>
void fill(zm_cpl_rec_t* c, int field) {
  switch (field) {
    case 0:  c->w0 = ZM_W0_TYPE_MASK; break;
    case 1:  c->w0 = ZM_W0_TAG_MASK; break;
    case 2:  c->w0 = ZM_W0_SLOT_MASK; break;
    case 3:  c->w0 = ZM_CPL_W0_STATUS_MASK; break;
    case 4:  c->counts = ZM_CPL_W1_SINGULAR_MASK; break;
    case 5:  c->counts = ZM_CPL_W1_RESIDUAL_MASK; break;
    case 6:  c->passes = ZM_CPL_W2_PASSES_MASK; break;
    case 7:  c->passes = ZM_CPL_W2_FALLBACK_MASK; break;
    case 8:  std::memset(c->delta, 0xff, sizeof c->delta); break;
    case 9:  std::memset(c->kappa, 0xff, sizeof c->kappa); break;
    case 10: std::memset(c->gamma, 0xff, sizeof c->gamma); break;
    case 11: std::memset(c->sinr_log2, 0xff, sizeof c->sinr_log2); break;
    default: break;
  }
}

template <typename T>
uint32_t record_word(int field, int word) {
  T record;
  uint32_t words[sizeof(T) / 4];
  std::memset(&record, 0, sizeof record);
  fill(&record, field);
  std::memcpy(words, &record, sizeof record);
  return words[word];
}

}  // namespace

extern "C" {

int zm_hdr_reg(int index) { return static_cast<int>(kRegs[index]); }
int zm_hdr_reg_count() { return static_cast<int>(sizeof kRegs / sizeof kRegs[0]); }
int zm_hdr_int(int index) { return static_cast<int>(kInts[index]); }
int zm_hdr_status(int index) { return static_cast<int>(kStatus[index]); }
int zm_hdr_id() { return static_cast<int>(ZM_ID_VALUE); }
int zm_hdr_record_bytes(int kind) {
  return kind == 0 ? sizeof(zm_ul_desc_t) : kind == 1 ? sizeof(zm_dl_desc_t) : sizeof(zm_cpl_rec_t);
}

int zm_hdr_record_word(int kind, int field, int word) {
  uint32_t value;
  if (kind == 0) {
    value = record_word<zm_ul_desc_t>(field, word);
  } else if (kind == 1) {
    value = record_word<zm_dl_desc_t>(field, word);
  } else {
    value = record_word<zm_cpl_rec_t>(field, word);
  }
  return static_cast<int>(value);
}

}
