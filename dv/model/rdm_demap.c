#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"

static const uint16_t recip_table[32] = {
    64528, 62602, 60787, 59075, 57456, 55924, 54471, 53092, 51782, 50534, 49345,
    48210, 47127, 46091, 45100, 44151, 43240, 42367, 41528, 40721, 39946, 39199,
    38480, 37787, 37118, 36472, 35849, 35246, 34664, 34100, 33554, 33026};

// round(2^15 cos a) and round(2^15 sin a)
enum { A_PI16, A_PI12, A_PI8, A_3PI16, A_PI6, A_PI4 };
static const int64_t cos_q[6] = {32138, 31651, 30274, 27246, 28378, 23170};
static const int64_t sin_q[6] = {6393, 8481, 12540, 18205, 16384, 23170};

int rdm_mod_bits(int modulation) { return 2 + (modulation & 3); }

static int clamp_ratio(int r) { return r < 0x1000 ? 0x1000 : r > 0x7FFF ? 0x7FFF : r; }

void rdm_radii(int modulation, int ring1, int ring2, int *r1, int *r2, int *r3) {
  int inner = modulation == RDM_MOD_16APSK ? 1792 : 1184;
  *r1 = inner;
  *r2 = (int)(((int64_t)inner * clamp_ratio(ring1) + 2048) >> 12);
  *r3 = (int)(((int64_t)inner * clamp_ratio(ring2) + 2048) >> 12);
}

// P(R, a) for a below pi/4 (mirror false) or pi/2 - a (mirror true)
static void polar(int r, int angle, int mirror, int *px, int *py) {
  int64_t c = ((int64_t)r * cos_q[angle] + 16384) >> 15;
  int64_t s = ((int64_t)r * sin_q[angle] + 16384) >> 15;
  *px = (int)(mirror ? s : c);
  *py = (int)(mirror ? c : s);
}

// first-quadrant point table of a modulation, by label
int rdm_point_table(int modulation, int ring1, int ring2, int px[8], int py[8]) {
  int r1, r2, r3;
  rdm_radii(modulation, ring1, ring2, &r1, &r2, &r3);
  switch (modulation & 3) {
    case RDM_MOD_QPSK:
      polar(4096, A_PI4, 0, &px[0], &py[0]);
      return 1;
    case RDM_MOD_8PSK:
      polar(4096, A_PI8, 0, &px[0], &py[0]);
      polar(4096, A_PI8, 1, &px[1], &py[1]);
      return 2;
    case RDM_MOD_16APSK:
      polar(r2, A_PI4, 0, &px[0], &py[0]);
      polar(r2, A_PI12, 0, &px[1], &py[1]);
      polar(r2, A_PI12, 1, &px[2], &py[2]);
      polar(r1, A_PI4, 0, &px[3], &py[3]);
      return 4;
    default:
      polar(r3, A_PI16, 0, &px[0], &py[0]);
      polar(r3, A_3PI16, 0, &px[1], &py[1]);
      polar(r3, A_PI16, 1, &px[2], &py[2]);
      polar(r3, A_3PI16, 1, &px[3], &py[3]);
      polar(r2, A_PI12, 0, &px[4], &py[4]);
      polar(r2, A_PI4, 0, &px[5], &py[5]);
      polar(r1, A_PI4, 0, &px[6], &py[6]);
      polar(r2, A_PI12, 1, &px[7], &py[7]);
      return 8;
  }
}

// transmitted point of a label, b0 in the top bit, from the demapper's own radii of the
// programmed ratios, in double precision
rdm_cpx_t rdm_mod_point(int modulation, int label, int ring1, int ring2) {
  static const double quadrant_angle[4][8] = {
      {1 / 4.0},
      {1 / 8.0, 3 / 8.0},
      {1 / 4.0, 1 / 12.0, 5 / 12.0, 1 / 4.0},
      {1 / 16.0, 3 / 16.0, 7 / 16.0, 5 / 16.0, 1 / 12.0, 1 / 4.0, 1 / 4.0, 5 / 12.0}};
  static const int ring_of[4][8] = {
      {0}, {0, 0}, {2, 2, 2, 1}, {3, 3, 3, 3, 2, 2, 1, 2}};
  int nb = rdm_mod_bits(modulation);
  int b0 = (label >> (nb - 1)) & 1, b1 = (label >> (nb - 2)) & 1;
  int k = label & ((1 << (nb - 2)) - 1);
  int m = modulation & 3;
  int radius[4] = {4096, 0, 0, 0};
  if (m >= RDM_MOD_16APSK)
    rdm_radii(m, ring1, ring2, &radius[1], &radius[2], &radius[3]);
  double r = radius[ring_of[m][k]] / 4096.0;
  double a = M_PI * quadrant_angle[m][k];
  rdm_cpx_t p = {(1 - 2 * b0) * r * cos(a), (1 - 2 * b1) * r * sin(a)};
  return p;
}

// cma radius E|s|^4 / E|s|^2 of a constellation in uq4.12, as software derives it
int rdm_cma_radius(int modulation, int ring1, int ring2) {
  int px[8], py[8];
  int n = rdm_point_table(modulation, ring1, ring2, px, py);
  double m2 = 0.0, m4 = 0.0;
  for (int k = 0; k < n; k++) {
    double e = ((double)px[k] * px[k] + (double)py[k] * py[k]) / (4096.0 * 4096.0);
    m2 += e;
    m4 += e * e;
  }
  return (int)lround(4096.0 * m4 / m2);
}

// first-quadrant angle at least a: y C >= x S
static int at_least(int64_t x, int64_t y, int angle, int mirror) {
  int64_t c = mirror ? sin_q[angle] : cos_q[angle], s = mirror ? cos_q[angle] : sin_q[angle];
  return y * c >= x * s;
}

// hard decision of one symbol
void rdm_slice(int modulation, int ring1, int ring2, int has_apsk, int re, int im, int *dr,
               int *di) {
  int px[8], py[8], r1, r2, r3, k = 0;
  int m = modulation & 3;
  if (!has_apsk && m >= RDM_MOD_16APSK) m = RDM_MOD_QPSK;
  rdm_point_table(m, ring1, ring2, px, py);
  rdm_radii(m, ring1, ring2, &r1, &r2, &r3);
  int64_t x = re < 0 ? -(int64_t)re : re, y = im < 0 ? -(int64_t)im : im;
  int64_t p4 = 4 * (x * x + y * y);
  switch (m) {
    case RDM_MOD_QPSK:
      k = 0;
      break;
    case RDM_MOD_8PSK:
      k = y >= x;
      break;
    case RDM_MOD_16APSK:
      if (p4 < (int64_t)(r1 + r2) * (r1 + r2)) k = 3;
      else if (!at_least(x, y, A_PI6, 0)) k = 1;
      else if (at_least(x, y, A_PI6, 1)) k = 2;
      else k = 0;
      break;
    default:
      if (p4 < (int64_t)(r1 + r2) * (r1 + r2)) k = 6;
      else if (p4 >= (int64_t)(r2 + r3) * (r2 + r3)) {
        if (!at_least(x, y, A_PI8, 0)) k = 0;
        else if (y < x) k = 1;
        else if (!at_least(x, y, A_PI8, 1)) k = 3;
        else k = 2;
      } else if (!at_least(x, y, A_PI6, 0)) k = 4;
      else if (at_least(x, y, A_PI6, 1)) k = 7;
      else k = 5;
      break;
  }
  *dr = re < 0 ? -px[k] : px[k];
  *di = im < 0 ? -py[k] : py[k];
}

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

static int llr_of(int64_t d, int v, int *sat) {
  if (v == 0) v = 1;
  int e = 31 - __builtin_clz((unsigned)v);
  int i = (int)((((uint32_t)v << (15 - e)) >> 10) & 31);
  int64_t u = d >> e;
  if (u > 131072) u = 131072;
  if (u < -131072) u = -131072;
  int64_t q = (u * recip_table[i] + ((int64_t)1 << 24)) >> 25;
  if (q > 31) {
    (*sat)++;
    return 31;
  }
  if (q < -31) {
    (*sat)++;
    return -31;
  }
  // zero is kept for an exact tie, the other differences keep their sign
  if (q == 0 && d != 0) q = d > 0 ? 1 : -1;
  return (int)q;
}

// max-log llrs of one symbol, b0 first
static void demap_symbol(int modulation, int ring1, int ring2, int re, int im, int v, int *llr,
                         int *sat) {
  int px[8], py[8];
  int n = rdm_point_table(modulation, ring1, ring2, px, py);
  int nb = rdm_mod_bits(modulation);
  int64_t x = re < 0 ? -(int64_t)re : re, y = im < 0 ? -(int64_t)im : im;
  int64_t d[8], min_d = INT64_MAX, min_r = INT64_MAX, min_i = INT64_MAX;
  for (int k = 0; k < n; k++) {
    int64_t e = (int64_t)px[k] * px[k] + (int64_t)py[k] * py[k];
    d[k] = e - 2 * x * px[k] - 2 * y * py[k];
    int64_t dr = e + 2 * x * px[k] - 2 * y * py[k];
    int64_t di = e - 2 * x * px[k] + 2 * y * py[k];
    if (d[k] < min_d) min_d = d[k];
    if (dr < min_r) min_r = dr;
    if (di < min_i) min_i = di;
  }
  for (int b = 0; b < RDM_BITS_MAX; b++) llr[b] = 0;
  int64_t d0 = min_r - min_d, d1 = min_i - min_d;
  llr[0] = llr_of(re < 0 ? -d0 : d0, v, sat);
  llr[1] = llr_of(im < 0 ? -d1 : d1, v, sat);
  for (int b = 2; b < nb; b++) {
    int shift = nb - 1 - b;
    int64_t one = INT64_MAX, zero = INT64_MAX;
    for (int k = 0; k < n; k++) {
      if ((k >> shift) & 1) {
        if (d[k] < one) one = d[k];
      } else if (d[k] < zero) {
        zero = d[k];
      }
    }
    llr[b] = llr_of(one - zero, v, sat);
  }
}

int rdm_dm_estimate(void) { return estimate; }

void rdm_dm_word(const rdm_dm_sym_t *syms, int beats, int mer_win, int nvar_override, int nvar,
                 int ring1, int ring2, int has_apsk, rdm_dm_beat_t *beat) {
  int v = nvar_override ? nvar : estimate;
  int next_estimate = estimate;
  memset(beat, 0, sizeof(*beat));

  for (int s = 0; s < 8; s++) {
    const rdm_dm_sym_t *x = &syms[s];
    if (x->field != RDM_FLD_DATA) continue;
    int m = x->modulation & 3;
    if (!has_apsk && m >= RDM_MOD_16APSK) m = RDM_MOD_QPSK;
    int j = beat->count++;
    if (j == 0) beat->frame_id = x->frame_id;
    if (x->eof) {
      beat->last = 1;
      beat->aborted = x->aborted;
    }
    demap_symbol(m, ring1, ring2, x->re, x->im, v, beat->llr[j], &beat->llr_sat);
    beat->soft[j][0] = x->re;
    beat->soft[j][1] = x->im;

    // mer window, its length latched at the first symbol
    if (window_fill == 0) {
      int w = mer_win < 3 ? 3 : mer_win > 16 ? 16 : mer_win;
      window_bits = w;
    }
    int dr, di;
    rdm_slice(m, ring1, ring2, has_apsk, x->re, x->im, &dr, &di);
    int64_t er = x->re - dr, ei = x->im - di;
    sum_sig += (uint64_t)((int64_t)dr * dr + (int64_t)di * di);
    sum_err += (uint64_t)(er * er + ei * ei);
    window_fill++;
    if (window_fill == ((int64_t)1 << window_bits)) {
      beat->mer_done = 1;
      beat->mer_sig = (uint32_t)(sum_sig >> 16);
      beat->mer_err = (uint32_t)(sum_err >> 16);
      uint64_t n = sum_err >> (window_bits + 10);
      beat->nvar_sat = n > 65535;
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
