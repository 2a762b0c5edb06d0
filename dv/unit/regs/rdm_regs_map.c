#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../../sw/rdm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { KIND_FIXED, KIND_CONFIG, KIND_STORAGE, KIND_STATUS };

typedef struct {
  const char *name;
  uint32_t offset;
  uint32_t access;
  uint32_t reset;
  uint32_t writable;
  int kind;
} reg_entry_t;

typedef struct {
  const char *name;
  uint32_t mask;
  uint32_t shift;
} field_entry_t;

#define F(reg, field) {#reg "." #field, RDM_##reg##_##field##_MASK, RDM_##reg##_##field##_SHIFT}
#define FM(reg, field) RDM_##reg##_##field##_MASK
#define CFG(reg, kind, mask) {#reg, RDM_##reg##_OFFSET, RDM_ACCESS_RW, RDM_##reg##_RESET, mask, kind}
#define STAT(reg) {#reg, RDM_##reg##_OFFSET, RDM_ACCESS_RO, 0u, 0u, KIND_STATUS}

static const reg_entry_t regs[] = {
    {"ID", RDM_ID_OFFSET, RDM_ID_ACCESS, RDM_ID_RESET, 0u, KIND_FIXED},
    {"BUILD", RDM_BUILD_OFFSET, RDM_BUILD_ACCESS, 0u, 0u, KIND_FIXED},
    {"CTRL", RDM_CTRL_OFFSET, RDM_CTRL_ACCESS, RDM_CTRL_RESET, 0u, KIND_FIXED},
    {"COMMIT_STATUS", RDM_COMMIT_STATUS_OFFSET, RDM_COMMIT_STATUS_ACCESS,
     RDM_COMMIT_STATUS_RESET, 0u, KIND_FIXED},
    {"IRQ_STATUS", RDM_IRQ_STATUS_OFFSET, RDM_IRQ_STATUS_ACCESS, RDM_IRQ_STATUS_RESET,
     RDM_IRQ_MASK, KIND_FIXED},
    {"IRQ_ENABLE", RDM_IRQ_ENABLE_OFFSET, RDM_IRQ_ENABLE_ACCESS, RDM_IRQ_ENABLE_RESET,
     RDM_IRQ_MASK, KIND_FIXED},
    STAT(LOCK),
    STAT(SYNC_HEADER),
    STAT(FRONT_DC_EST),
    STAT(FRONT_IQ_EST),
    STAT(FRONT_AGC_EST),
    STAT(DEROT_FREQ_EST),
    STAT(MFILT_GAIN_EST),
    STAT(TED_INTEG_LO),
    STAT(TED_INTEG_HI),
    STAT(TED_METRIC),
    STAT(CARRIER_EST),
    STAT(MER_SIG),
    STAT(MER_ERR),
    STAT(NVAR_EST),
    STAT(OBUF_LEVEL),
    CFG(FRONT_CTRL, KIND_CONFIG,
        FM(FRONT_CTRL, DC_FREEZE) | FM(FRONT_CTRL, DC_OVERRIDE) | FM(FRONT_CTRL, DC_SHIFT) |
            FM(FRONT_CTRL, IQ_FREEZE) | FM(FRONT_CTRL, IQ_OVERRIDE) | FM(FRONT_CTRL, IQ_SHIFT) |
            FM(FRONT_CTRL, AGC_FREEZE) | FM(FRONT_CTRL, AGC_OVERRIDE) | FM(FRONT_CTRL, AGC_SHIFT)),
    CFG(FRONT_DC, KIND_CONFIG, FM(FRONT_DC, DC_RE) | FM(FRONT_DC, DC_IM)),
    CFG(FRONT_IQ, KIND_CONFIG, FM(FRONT_IQ, IQ_GAIN) | FM(FRONT_IQ, IQ_PHASE)),
    CFG(FRONT_AGC, KIND_CONFIG, FM(FRONT_AGC, AGC_GAIN) | FM(FRONT_AGC, AGC_TARGET)),
    CFG(DEROT_FREQ, KIND_CONFIG, FM(DEROT_FREQ, FREQ)),
    CFG(DEROT_RAMP, KIND_CONFIG, FM(DEROT_RAMP, RAMP)),
    CFG(DEROT_CTRL, KIND_CONFIG, FM(DEROT_CTRL, RAMP_EN) | FM(DEROT_CTRL, RAMP_CLEAR)),
    CFG(ICTL_STEP_LO, KIND_CONFIG, FM(ICTL_STEP_LO, STEP)),
    CFG(ICTL_STEP_HI, KIND_CONFIG, FM(ICTL_STEP_HI, STEP)),
    CFG(DECIM, KIND_STORAGE, FM(DECIM, FACTOR)),
    CFG(DROPOUT, KIND_STORAGE, FM(DROPOUT, CLOCKS)),
    CFG(TED_KP, KIND_CONFIG, FM(TED_KP, KP_MANT) | FM(TED_KP, KP_EXP)),
    CFG(TED_KI, KIND_CONFIG, FM(TED_KI, KI_MANT) | FM(TED_KI, KI_EXP)),
    CFG(TED_COMP, KIND_CONFIG, FM(TED_COMP, KDET) | FM(TED_COMP, COMP_SD)),
    CFG(TED_CTRL, KIND_CONFIG,
        FM(TED_CTRL, HOLD) | FM(TED_CTRL, CLEAR) | FM(TED_CTRL, LOCK_WIN)),
    CFG(TED_LOCK, KIND_CONFIG, FM(TED_LOCK, LOCK_ON) | FM(TED_LOCK, LOCK_OFF)),
    CFG(MFILT_AGC_CTRL, KIND_CONFIG,
        FM(MFILT_AGC_CTRL, AGC_FREEZE) | FM(MFILT_AGC_CTRL, AGC_OVERRIDE) |
            FM(MFILT_AGC_CTRL, AGC_SHIFT)),
    CFG(MFILT_AGC, KIND_CONFIG, FM(MFILT_AGC, AGC_GAIN) | FM(MFILT_AGC, AGC_TARGET)),
    CFG(SYNC_THRESH, KIND_CONFIG,
        FM(SYNC_THRESH, SEARCH_THRESH) | FM(SYNC_THRESH, CHECK_THRESH)),
    CFG(SYNC_CTRL, KIND_CONFIG, FM(SYNC_CTRL, MISS_LIMIT)),
    CFG(FRAME_UW_LO, KIND_CONFIG, FM(FRAME_UW_LO, UW)),
    CFG(FRAME_UW_HI, KIND_CONFIG, FM(FRAME_UW_HI, UW)),
    CFG(FRAME_LEN, KIND_CONFIG, FM(FRAME_LEN, UW_LEN) | FM(FRAME_LEN, DATA_LEN)),
    CFG(FRAME_MODE, KIND_CONFIG,
        FM(FRAME_MODE, MODULATION) | FM(FRAME_MODE, PILOT_EN) | FM(FRAME_MODE, PILOT_CODE)),
    CFG(CARRIER_CTRL, KIND_CONFIG,
        FM(CARRIER_CTRL, FF_ENABLE) | FM(CARRIER_CTRL, AMP_ENABLE) |
            FM(CARRIER_CTRL, AMP_TARGET)),
    CFG(DEMAP_CTRL, KIND_CONFIG,
        FM(DEMAP_CTRL, MER_WIN) | FM(DEMAP_CTRL, NVAR_OVERRIDE) | FM(DEMAP_CTRL, NVAR)),
    CFG(DEMAP_RING, KIND_CONFIG, FM(DEMAP_RING, RING1) | FM(DEMAP_RING, RING2)),
    CFG(EQ_CTRL, KIND_STORAGE,
        FM(EQ_CTRL, ENABLE) | FM(EQ_CTRL, DD_FORCE) | FM(EQ_CTRL, CMA_SHIFT) |
            FM(EQ_CTRL, LMS_SHIFT)),
    CFG(EQ_MER_THRESH, KIND_STORAGE, FM(EQ_MER_THRESH, MER_THRESH)),
    CFG(PLL_CTRL, KIND_STORAGE, FM(PLL_CTRL, ENABLE) | FM(PLL_CTRL, SLIP_THRESH)),
    CFG(PLL_GAIN, KIND_STORAGE, FM(PLL_GAIN, KP) | FM(PLL_GAIN, KI)),
    CFG(FLL_CTRL, KIND_STORAGE, FM(FLL_CTRL, ENABLE) | FM(FLL_CTRL, TRACK_EN)),
    CFG(FLL_GAIN, KIND_STORAGE, FM(FLL_GAIN, PULL_GAIN) | FM(FLL_GAIN, TRACK_GAIN)),
    CFG(CAP_CTRL, KIND_STORAGE, FM(CAP_CTRL, ARM) | FM(CAP_CTRL, AT_FRAME)),
    {"CAP_STATUS", RDM_CAP_STATUS_OFFSET, RDM_ACCESS_RO, RDM_CAP_STATUS_RESET, 0u, KIND_FIXED},
};

static const field_entry_t fields[] = {
    F(LOCK, TIMING_LOCK), F(LOCK, FRAME_LOCK), F(LOCK, SYNC_STATE), F(LOCK, FRAME_ID),
    F(SYNC_HEADER, LAST_HEADER), F(FRONT_DC_EST, DC_RE), F(FRONT_DC_EST, DC_IM),
    F(FRONT_IQ_EST, IQ_GAIN), F(FRONT_IQ_EST, IQ_PHASE), F(FRONT_AGC_EST, AGC_GAIN),
    F(DEROT_FREQ_EST, FREQ), F(MFILT_GAIN_EST, GAIN), F(TED_METRIC, METRIC),
    F(CARRIER_EST, PHASE), F(CARRIER_EST, AMP), F(NVAR_EST, NVAR),
    F(OBUF_LEVEL, LLR_LEVEL), F(OBUF_LEVEL, SOFT_LEVEL),
    F(BUILD, LANES), F(BUILD, HAS_EQ), F(BUILD, HAS_APSK), F(BUILD, HAS_SOFT),
    F(COMMIT_STATUS, PENDING), F(COMMIT_STATUS, DONE), F(COMMIT_STATUS, BANK),
    F(FRONT_CTRL, DC_FREEZE), F(FRONT_CTRL, DC_OVERRIDE), F(FRONT_CTRL, DC_SHIFT),
    F(FRONT_CTRL, IQ_FREEZE), F(FRONT_CTRL, IQ_OVERRIDE), F(FRONT_CTRL, IQ_SHIFT),
    F(FRONT_CTRL, AGC_FREEZE), F(FRONT_CTRL, AGC_OVERRIDE), F(FRONT_CTRL, AGC_SHIFT),
    F(FRONT_DC, DC_RE), F(FRONT_DC, DC_IM), F(FRONT_IQ, IQ_GAIN), F(FRONT_IQ, IQ_PHASE),
    F(FRONT_AGC, AGC_GAIN), F(FRONT_AGC, AGC_TARGET),
    F(DEROT_FREQ, FREQ), F(DEROT_RAMP, RAMP), F(DEROT_CTRL, RAMP_EN), F(DEROT_CTRL, RAMP_CLEAR),
    F(ICTL_STEP_LO, STEP), F(ICTL_STEP_HI, STEP),
    F(TED_KP, KP_MANT), F(TED_KP, KP_EXP), F(TED_KI, KI_MANT), F(TED_KI, KI_EXP),
    F(TED_COMP, KDET), F(TED_COMP, COMP_SD), F(TED_CTRL, HOLD), F(TED_CTRL, CLEAR),
    F(TED_CTRL, LOCK_WIN), F(TED_LOCK, LOCK_ON), F(TED_LOCK, LOCK_OFF),
    F(MFILT_AGC_CTRL, AGC_FREEZE), F(MFILT_AGC_CTRL, AGC_OVERRIDE), F(MFILT_AGC_CTRL, AGC_SHIFT),
    F(MFILT_AGC, AGC_GAIN), F(MFILT_AGC, AGC_TARGET), F(MFILT_COEF, COEF),
    F(SYNC_THRESH, SEARCH_THRESH), F(SYNC_THRESH, CHECK_THRESH), F(SYNC_CTRL, MISS_LIMIT),
    F(FRAME_UW_LO, UW), F(FRAME_UW_HI, UW), F(FRAME_LEN, UW_LEN), F(FRAME_LEN, DATA_LEN),
    F(FRAME_MODE, MODULATION), F(FRAME_MODE, PILOT_EN), F(FRAME_MODE, PILOT_CODE),
    F(CARRIER_CTRL, FF_ENABLE), F(CARRIER_CTRL, AMP_ENABLE), F(CARRIER_CTRL, AMP_TARGET),
    F(DEMAP_CTRL, MER_WIN), F(DEMAP_CTRL, NVAR_OVERRIDE), F(DEMAP_CTRL, NVAR),
    F(DEMAP_RING, RING1), F(DEMAP_RING, RING2),
};

/* counter names in the order of the interface specification's counter table */
static const char *const counter_names[RDM_CNT_COUNT] = {
    "FRONT_DC_SAT",   "FRONT_IQ_SAT",     "FRONT_AGC_SAT",   "FRONT_LOOP_SAT",
    "DEROT_FREQ_SAT", "DEROT_MULT_SAT",   "MFILT_OUT_SAT",   "MFILT_GAIN_SAT",
    "MFILT_LOOP_SAT", "ICTL_CLAMP",       "TED_INT_SAT",     "TED_LOCK_GAIN",
    "TED_LOCK_LOSS",  "SYNC_FRAME_OK",    "SYNC_UW_MISS",    "SYNC_SLIP",
    "SYNC_SLIP_DROP", "SYNC_HDR_FAIL",    "SYNC_HDR_MISM",   "SYNC_LOCK_GAIN",
    "SYNC_LOCK_LOSS", "CARRIER_ROT_SAT",  "CARRIER_REF_MISS", "DEMAP_LLR_SAT",
    "DEMAP_MER_DONE", "OBUF_FRAME_OUT",   "OBUF_FRAME_DROP", "OBUF_FRAME_ABORT",
    "SOFT_FRAME_OUT", "SOFT_FRAME_DROP",  "SOFT_FRAME_ABORT",
};

/* counter index of each name, from the header */
static const uint32_t counter_index[RDM_CNT_COUNT] = {
    RDM_CNT_FRONT_DC_SAT,   RDM_CNT_FRONT_IQ_SAT,     RDM_CNT_FRONT_AGC_SAT,
    RDM_CNT_FRONT_LOOP_SAT, RDM_CNT_DEROT_FREQ_SAT,   RDM_CNT_DEROT_MULT_SAT,
    RDM_CNT_MFILT_OUT_SAT,  RDM_CNT_MFILT_GAIN_SAT,   RDM_CNT_MFILT_LOOP_SAT,
    RDM_CNT_ICTL_CLAMP,     RDM_CNT_TED_INT_SAT,      RDM_CNT_TED_LOCK_GAIN,
    RDM_CNT_TED_LOCK_LOSS,  RDM_CNT_SYNC_FRAME_OK,    RDM_CNT_SYNC_UW_MISS,
    RDM_CNT_SYNC_SLIP,      RDM_CNT_SYNC_SLIP_DROP,   RDM_CNT_SYNC_HDR_FAIL,
    RDM_CNT_SYNC_HDR_MISM,  RDM_CNT_SYNC_LOCK_GAIN,   RDM_CNT_SYNC_LOCK_LOSS,
    RDM_CNT_CARRIER_ROT_SAT, RDM_CNT_CARRIER_REF_MISS, RDM_CNT_DEMAP_LLR_SAT,
    RDM_CNT_DEMAP_MER_DONE, RDM_CNT_OBUF_FRAME_OUT,   RDM_CNT_OBUF_FRAME_DROP,
    RDM_CNT_OBUF_FRAME_ABORT, RDM_CNT_SOFT_FRAME_OUT, RDM_CNT_SOFT_FRAME_DROP,
    RDM_CNT_SOFT_FRAME_ABORT,
};

/* interrupt bits raised by each counter's event, from the interrupt table */
static uint32_t irq_of_counter(uint32_t n) {
  switch (n) {
    case RDM_CNT_TED_LOCK_GAIN: return RDM_IRQ_TIMING_LOCK;
    case RDM_CNT_TED_LOCK_LOSS: return RDM_IRQ_TIMING_LOSS;
    case RDM_CNT_SYNC_LOCK_GAIN: return RDM_IRQ_FRAME_LOCK;
    case RDM_CNT_SYNC_LOCK_LOSS: return RDM_IRQ_FRAME_LOSS;
    case RDM_CNT_SYNC_HDR_FAIL: return RDM_IRQ_HDR_FAIL;
    case RDM_CNT_SYNC_HDR_MISM: return RDM_IRQ_HDR_MISMATCH;
    case RDM_CNT_SYNC_SLIP: return RDM_IRQ_SLIP;
    case RDM_CNT_SYNC_SLIP_DROP: return RDM_IRQ_SLIP_DROP;
    case RDM_CNT_OBUF_FRAME_DROP: return RDM_IRQ_OBUF_DROP;
    case RDM_CNT_OBUF_FRAME_ABORT: return RDM_IRQ_OBUF_ABORT;
    case RDM_CNT_SOFT_FRAME_DROP: return RDM_IRQ_SOFT_DROP;
    case RDM_CNT_SOFT_FRAME_ABORT: return RDM_IRQ_SOFT_ABORT;
    case RDM_CNT_DEMAP_MER_DONE: return RDM_IRQ_MER_DONE;
    case RDM_CNT_SYNC_UW_MISS: return RDM_IRQ_UW_MISS;
    case RDM_CNT_FRONT_DC_SAT:
    case RDM_CNT_FRONT_IQ_SAT:
    case RDM_CNT_FRONT_AGC_SAT:
    case RDM_CNT_FRONT_LOOP_SAT:
    case RDM_CNT_DEROT_FREQ_SAT:
    case RDM_CNT_DEROT_MULT_SAT:
    case RDM_CNT_MFILT_OUT_SAT:
    case RDM_CNT_MFILT_GAIN_SAT:
    case RDM_CNT_MFILT_LOOP_SAT:
    case RDM_CNT_ICTL_CLAMP:
    case RDM_CNT_TED_INT_SAT:
    case RDM_CNT_CARRIER_ROT_SAT:
    case RDM_CNT_DEMAP_LLR_SAT: return RDM_IRQ_SATURATION;
    default: return 0u;
  }
}

int rdm_reg_count(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }

const char *rdm_reg_name(int i) { return regs[i].name; }

int rdm_reg_offset(int i) { return (int)regs[i].offset; }

int rdm_reg_access(int i) { return (int)regs[i].access; }

int rdm_reg_kind(int i) { return regs[i].kind; }

int rdm_reg_writable(int i) { return (int)regs[i].writable; }

int rdm_reg_reset(int i, int gateway) {
  if (strcmp(regs[i].name, "BUILD") == 0) {
    return (int)(gateway ? RDM_BUILD_RESET_GATEWAY : RDM_BUILD_RESET_TELEMETRY);
  }
  return (int)regs[i].reset;
}

int rdm_reg_find(const char *name) {
  for (int i = 0; i < rdm_reg_count(); i++) {
    if (strcmp(regs[i].name, name) == 0) return i;
  }
  return -1;
}

/* field value of a register word; an unknown name returns -1 in *ok */
int rdm_field(const char *name, int word, int *ok) {
  for (size_t i = 0; i < sizeof(fields) / sizeof(fields[0]); i++) {
    if (strcmp(fields[i].name, name) == 0) {
      *ok = 1;
      return (int)(((uint32_t)word & fields[i].mask) >> fields[i].shift);
    }
  }
  *ok = 0;
  fprintf(stderr, "rdm_field: unknown field %s\n", name);
  return 0;
}

int rdm_coef_offset(int k) { return (int)RDM_MFILT_COEF_OFFSET(k); }
int rdm_coef_reset(int k) { return (int)RDM_MFILT_COEF_RESET(k); }
int rdm_coef_count(void) { return (int)RDM_MFILT_COEF_COUNT; }

int rdm_cnt_count(void) { return (int)RDM_CNT_COUNT; }
int rdm_cnt_offset(int n) { return (int)RDM_CNT_OFFSET(n); }
const char *rdm_cnt_name(int j) { return counter_names[j]; }
int rdm_cnt_index(int j) { return (int)counter_index[j]; }
int rdm_cnt_irq(int n) { return (int)irq_of_counter((uint32_t)n); }

int rdm_const(const char *name) {
  static const struct {
    const char *name;
    uint32_t value;
  } consts[] = {
      {"CTRL_COMMIT", RDM_CTRL_COMMIT_MASK},
      {"CTRL_CNT_CLEAR", RDM_CTRL_CNT_CLEAR_MASK},
      {"IRQ_COMMIT_DONE", RDM_IRQ_COMMIT_DONE},
      {"IRQ_MASK", RDM_IRQ_MASK},
      {"CAP_DATA_FIRST", RDM_CAP_DATA_OFFSET(0)},
      {"CAP_DATA_LAST", RDM_CAP_DATA_OFFSET(RDM_CAP_DATA_COUNT - 1)},
      {"UW_LEN_MIN", RDM_FRAME_UW_LEN_MIN},
      {"UW_LEN_MAX", RDM_FRAME_UW_LEN_MAX},
      {"DATA_LEN_MIN", RDM_FRAME_DATA_LEN_MIN},
      {"DATA_LEN_MAX", RDM_FRAME_DATA_LEN_MAX},
      {"DECIM_MAX", RDM_DECIM_FACTOR_MAX},
      {"STEP_MIN_HI", (uint32_t)(RDM_STEP_MIN >> 32)},
      {"STEP_MIN_LO", (uint32_t)RDM_STEP_MIN},
      {"STEP_MAX_HI", (uint32_t)(RDM_STEP_MAX >> 32)},
      {"STEP_MAX_LO", (uint32_t)RDM_STEP_MAX},
      {"CNT_MAX", RDM_CNT_MAX},
      {"MOD_16APSK", RDM_MOD_16APSK},
      {"MOD_32APSK", RDM_MOD_32APSK},
  };
  for (size_t i = 0; i < sizeof(consts) / sizeof(consts[0]); i++) {
    if (strcmp(consts[i].name, name) == 0) return (int)consts[i].value;
  }
  fprintf(stderr, "rdm_const: unknown name %s\n", name);
  abort();
}

#ifdef __cplusplus
}
#endif
