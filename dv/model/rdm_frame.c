#include <math.h>
#include <string.h>

#include "rdm_model.h"

// parity part of the systematic extended golay (24,12) generator
static const uint16_t golay_parity[RDM_HDR_BITS] = {
    0xDC5, 0xB8B, 0x717, 0xE2D, 0xC5B, 0x8B7, 0x16F, 0x2DD, 0x5B9, 0xB71, 0x6E3, 0xFFE};

void rdm_rng_seed(rdm_rng_t *rng, uint64_t seed) {
  uint64_t z = seed;
  for (int i = 0; i < 4; i++) {
    z += 0x9E3779B97F4A7C15ull;
    uint64_t x = z;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    rng->s[i] = x ^ (x >> 31);
  }
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t rdm_rng_next(rdm_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double rdm_rng_uniform(rdm_rng_t *rng) { return (double)(rdm_rng_next(rng) >> 11) * 0x1.0p-53; }

double rdm_rng_gauss(rdm_rng_t *rng) {
  double u1 = rdm_rng_uniform(rng);
  double u2 = rdm_rng_uniform(rng);
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

// codeword bit i is sent i-th, information bits first
uint32_t rdm_golay_encode(int info) {
  uint32_t parity = 0;
  for (int i = 0; i < RDM_HDR_BITS; i++)
    if ((info >> i) & 1) parity ^= golay_parity[i];
  uint32_t parity_lsb_first = 0;
  for (int j = 0; j < RDM_HDR_BITS; j++)
    if ((parity >> (RDM_HDR_BITS - 1 - j)) & 1) parity_lsb_first |= 1u << j;
  return (uint32_t)(info & 0xFFF) | (parity_lsb_first << RDM_HDR_BITS);
}

// nearest codeword by exhaustive search, with its distance
int rdm_golay_decode(uint32_t word, int *info) {
  int best = 25;
  for (int m = 0; m < 4096; m++) {
    int d = __builtin_popcount(rdm_golay_encode(m) ^ word);
    if (d < best) {
      best = d;
      *info = m;
    }
  }
  return best;
}

int rdm_frame_header(const rdm_frame_cfg_t *cfg) {
  return (cfg->modulation & 3) | ((cfg->pilot_en & 1) << 2) | ((cfg->pilot_code & 31) << 3);
}

int rdm_frame_pilot_count(const rdm_frame_cfg_t *cfg) {
  if (!cfg->pilot_en) return 0;
  int spacing = RDM_PILOT_SYMS * (cfg->pilot_code + 1);
  return RDM_PILOT_SYMS * ((cfg->data_len - 1) / spacing);
}

int rdm_frame_length(const rdm_frame_cfg_t *cfg) {
  return cfg->uw_len + RDM_HDR_SYMS + cfg->data_len + rdm_frame_pilot_count(cfg);
}

rdm_cpx_t rdm_bpsk_point(int bit, int64_t k) {
  double a = (1 - 2 * bit) * M_SQRT1_2;
  rdm_cpx_t p = {a, a};
  if (k & 1) {
    rdm_cpx_t q = {-p.im, p.re};
    return q;
  }
  return p;
}

// zero-mean pilot block, eight of each qpsk point
static const uint8_t pilot_quadrant[RDM_PILOT_SYMS] = {0, 1, 3, 2, 2, 0, 1, 3, 1, 3, 2, 0, 3, 2, 0, 1,
                                                       2, 3, 1, 0, 0, 2, 3, 1, 3, 1, 0, 2, 1, 0, 2, 3};

rdm_cpx_t rdm_pilot_point(int i) {
  static const double re[4] = {M_SQRT1_2, -M_SQRT1_2, -M_SQRT1_2, M_SQRT1_2};
  static const double im[4] = {M_SQRT1_2, M_SQRT1_2, -M_SQRT1_2, -M_SQRT1_2};
  int q = pilot_quadrant[i & (RDM_PILOT_SYMS - 1)];
  rdm_cpx_t p = {re[q], im[q]};
  return p;
}

void rdm_frame_build(const rdm_frame_cfg_t *cfg, rdm_rng_t *rng, rdm_tx_frame_t *frame) {
  int k = 0;
  int header = rdm_frame_header(cfg);
  uint32_t code = rdm_golay_encode(header);
  int spacing = RDM_PILOT_SYMS * (cfg->pilot_code + 1);

  frame->header = header;
  frame->codeword = code;
  frame->data_len = cfg->data_len;
  frame->pilot_en = cfg->pilot_en;
  frame->pilot_code = cfg->pilot_code;
  frame->modulation = cfg->modulation;

  // unique word
  for (int i = 0; i < cfg->uw_len; i++, k++) {
    frame->field[k] = RDM_FLD_UW;
    frame->sym[k] = rdm_bpsk_point((int)((cfg->uw >> i) & 1), k);
  }

  // header, each code bit on four symbols
  for (int i = 0; i < RDM_HDR_SYMS; i++, k++) {
    frame->field[k] = RDM_FLD_HDR;
    frame->sym[k] = rdm_bpsk_point((int)((code >> (i / 4)) & 1), k);
  }

  // data and pilot blocks
  int nb = rdm_mod_bits(cfg->modulation);
  for (int d = 0; d < cfg->data_len; d++) {
    int label = 0;
    for (int b = 0; b < nb; b++) {
      int bit = (int)(rdm_rng_next(rng) >> 63);
      frame->bits[nb * d + b] = (uint8_t)bit;
      label = (label << 1) | bit;
    }
    frame->field[k] = RDM_FLD_DATA;
    frame->sym[k] = rdm_mod_point(cfg->modulation, label, cfg->ring1, cfg->ring2);
    k++;
    if (cfg->pilot_en && (d + 1) % spacing == 0 && d + 1 < cfg->data_len) {
      for (int p = 0; p < RDM_PILOT_SYMS; p++, k++) {
        frame->field[k] = RDM_FLD_PILOT;
        frame->sym[k] = rdm_pilot_point(p);
      }
    }
  }
  frame->length = k;
}
