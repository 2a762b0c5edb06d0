#include <string.h>

#include "rdm_model.h"

#define QPSK_A 2896

static const uint16_t recip_table[32] = {
    45628, 44266, 42983, 41772, 40628, 39544, 38517, 37542, 36615, 35733, 34892,
    34090, 33324, 32591, 31891, 31219, 30575, 29958, 29365, 28794, 28246, 27718,
    27209, 26719, 26246, 25790, 25349, 24923, 24511, 24112, 23727, 23353};

static int estimate;
static int window_bits;
static int64_t window_fill;
static uint64_t sum_sig;
static uint64_t sum_err;

void rdm_dm_reset(void) {
  estimate = 16384;
  window_bits = -1;
  window_fill = 0;
  sum_sig = sum_err = 0;
}

static int llr_of(int y, int v, int *sat) {
  if (v == 0) v = 1;
  int e = 31 - __builtin_clz((unsigned)v);
  int i = (int)((((uint32_t)v << (15 - e)) >> 10) & 31);
  int64_t p = (int64_t)y * recip_table[i];
  int64_t q = (p + ((int64_t)1 << (10 + e))) >> (11 + e);
  if (q > 31) {
    (*sat)++;
    return 31;
  }
  if (q < -31) {
    (*sat)++;
    return -31;
  }
  return (int)q;
}

void rdm_dm_word(const rdm_dm_sym_t *syms, int beats, int mer_win, int nvar_override, int nvar,
                 rdm_dm_beat_t *beat) {
  int v = nvar_override ? nvar : estimate;
  int next_estimate = estimate;
  memset(beat, 0, sizeof(*beat));

  for (int s = 0; s < 8; s++) {
    const rdm_dm_sym_t *x = &syms[s];
    if (x->field != RDM_FLD_DATA) continue;
    int j = beat->count++;
    if (j == 0) beat->frame_id = x->frame_id;
    if (x->eof) {
      beat->last = 1;
      beat->aborted = x->aborted;
    }
    beat->llr[j][0] = llr_of(x->re, v, &beat->llr_sat);
    beat->llr[j][1] = llr_of(x->im, v, &beat->llr_sat);
    beat->soft[j][0] = x->re;
    beat->soft[j][1] = x->im;

    // mer window, its length latched at the first symbol
    if (window_fill == 0) {
      int w = mer_win < 3 ? 3 : mer_win > 16 ? 16 : mer_win;
      window_bits = w;
    }
    int64_t dr = x->re >= 0 ? QPSK_A : -QPSK_A;
    int64_t di = x->im >= 0 ? QPSK_A : -QPSK_A;
    int64_t er = x->re - dr, ei = x->im - di;
    sum_sig += (uint64_t)(dr * dr + di * di);
    sum_err += (uint64_t)(er * er + ei * ei);
    window_fill++;
    if (window_fill == ((int64_t)1 << window_bits)) {
      beat->mer_done = 1;
      beat->mer_sig = (uint32_t)(sum_sig >> 16);
      beat->mer_err = (uint32_t)(sum_err >> 16);
      uint64_t n = sum_err >> (window_bits + 10);
      next_estimate = n > 65535 ? 65535 : (int)n;
      sum_sig = sum_err = 0;
      window_fill = 0;
    }
  }
  beat->valid = beat->count > 0;
  beat->first = beats != 0;
  beat->beats = beats;
  beat->nvar = v;
  estimate = next_estimate;
}
