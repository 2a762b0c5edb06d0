#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_svbits.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_LANES 16
#define RING 64
#define RAMP_FRAC_W 24

typedef __int128 wide_t;

// field i of a packed struct whose widths are listed msb first
static int64_t field(const svBitVecVal *v, const int *widths, int count, int index, int is_signed) {
  int lsb = 0;
  for (int i = count - 1; i > index; i--) lsb += widths[i];
  return is_signed ? get_signed(v, lsb, widths[index]) : (int64_t)get_bits(v, lsb, widths[index]);
}

static int64_t floor_shift(int64_t x, int s) { return s >= 0 ? (x >> s) : x * ((int64_t)1 << -s); }

static int64_t sat(int64_t x, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1, lo = -((int64_t)1 << (bits - 1));
  return x > hi ? hi : x < lo ? lo : x;
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return x < lo ? lo : x > hi ? hi : x; }

static int log2_lanes(int lanes) { return lanes == 16 ? 4 : lanes == 8 ? 3 : lanes == 4 ? 2 : 1; }

// Fade state of a gain loop for the clock after a decision. A faint vector (more than 24 dB
// below the target) is a fade only once the level average, taken before the vector of the
// decision, has come within 12 dB of the target. A fade ends on a vector within 12 dB of the
// target, or after 2^13 clocks, which also clears the settled state.
#define FADE_HOLD_LAST 0x1FFF

typedef struct {
  int fade;
  int settled;
  int hold;
  int64_t level;
} fade_state_t;

static void fade_next(fade_state_t *f, int decided, int64_t power, int64_t target) {
  fade_state_t n = *f;
  if (f->fade) {
    if (f->hold == FADE_HOLD_LAST) {
      n.fade = 0;
      n.settled = 0;
      n.hold = 0;
    } else {
      n.hold = f->hold + 1;
    }
  }
  if (decided) {
    if (power * 256 < target) {
      n.fade = n.settled;
    } else if (!f->fade || power * 16 >= target) {
      n.fade = 0;
      n.settled = n.settled || f->level * 16 >= target;
      n.hold = 0;
    }
    n.level = f->level + floor_shift(power - f->level, 4);
  }
  *f = n;
}

// front end
#define FRONT_FIELDS 19
static const int front_widths[FRONT_FIELDS] = {1, 1, 4, 16, 16, 1, 1, 4, 16, 16,
                                               1, 1, 4, 16, 16, 4, 4, 4, 1};
enum {
  F_DC_FREEZE, F_DC_OVERRIDE, F_DC_SHIFT, F_DC_RE, F_DC_IM, F_IQ_FREEZE, F_IQ_OVERRIDE,
  F_IQ_SHIFT, F_IQ_GAIN, F_IQ_PHASE, F_AGC_FREEZE, F_AGC_OVERRIDE, F_AGC_SHIFT, F_AGC_GAIN,
  F_AGC_TARGET, F_DC_ACQ_SHIFT, F_IQ_ACQ_SHIFT, F_GEAR_DWELL, F_GEAR_RESTART
};

typedef struct {
  int valid;
  int u[MAX_LANES][2];
  int v[MAX_LANES][2];
  int y[MAX_LANES][2];
} front_rec_t;

static struct {
  int64_t cycle;
  int64_t dc[2];
  int64_t gain;
  int64_t phase;
  int64_t agc;
  fade_state_t fade;
  int gear_step;
  int64_t gear_count;
  int gear_tracking;
  int mean_count;
  int64_t mean[2];
  front_rec_t rec[RING];
} fe;

static int top16s(int64_t acc) { return (int)(int16_t)(uint16_t)((uint64_t)acc >> 16); }

int rdm_dpi_front(int lanes, int rst_n, const svBitVecVal *cfg, int restart, int valid,
                  const svBitVecVal *vec, svBitVecVal *out_vec) {
  int b = log2_lanes(lanes);
  int64_t t = fe.cycle;
  memset(out_vec, 0, 48);
  if (!rst_n) {
    memset(&fe, 0, sizeof(fe));
    fe.agc = (int64_t)1 << 28;
    fe.cycle = t + 1;
    return 0;
  }
#define CF(i, s) field(cfg, front_widths, FRONT_FIELDS, i, s)
  front_rec_t *out = &fe.rec[(t - 6 + RING) % RING];
  int out_valid = t >= 6 && out->valid;
  if (out_valid) put_vec(out_vec, lanes, out->y);

  // data path of the vectors in flight
  front_rec_t *r0 = &fe.rec[t % RING];
  memset(r0, 0, sizeof(*r0));
  if (valid) {
    int x[MAX_LANES][2];
    get_vec(vec, lanes, x);
    r0->valid = 1;
    for (int l = 0; l < lanes; l++)
      for (int c = 0; c < 2; c++) r0->u[l][c] = (int)sat(16 * x[l][c] - top16s(fe.dc[c]), 16);
  }
  front_rec_t *r1 = &fe.rec[(t - 1 + RING) % RING];
  if (t >= 1 && r1->valid) {
    int64_t g = top16s(fe.gain), p = top16s(fe.phase);
    for (int l = 0; l < lanes; l++) {
      r1->v[l][0] = r1->u[l][0];
      r1->v[l][1] =
          (int)sat(r1->u[l][1] + floor_shift(g * r1->u[l][1] + p * r1->u[l][0] + (1 << 14), 15), 16);
    }
  }
  front_rec_t *r4 = &fe.rec[(t - 4 + RING) % RING];
  if (t >= 4 && r4->valid) {
    int64_t a = (int64_t)(((uint64_t)fe.agc >> 16) & 0xFFFF);
    for (int l = 0; l < lanes; l++)
      for (int c = 0; c < 2; c++) r4->y[l][c] = (int)sat(floor_shift(a * r4->v[l][c] + (1 << 15), 16), 12);
  }

  // fade flag of the agc, from the power of the vector whose update falls in this cycle
  front_rec_t *ra = &fe.rec[(t - (9 + b) + RING) % RING];
  int64_t target = (int64_t)lanes * 128 * CF(F_AGC_TARGET, 0), power = 0;
  int decided = t >= 9 + b && ra->valid;
  if (decided)
    for (int l = 0; l < lanes; l++)
      power += (int64_t)ra->y[l][0] * ra->y[l][0] + (int64_t)ra->y[l][1] * ra->y[l][1];
  fade_next(&fe.fade, decided, power, target);
  int hold = fe.fade.fade && !CF(F_AGC_OVERRIDE, 0) && !CF(F_AGC_FREEZE, 0);

  // gear: shifts of the current step, which ends after 2^(dwell + step) updates, and tracking
  // kept until a restart
  int dc_track = (int)CF(F_DC_SHIFT, 0), iq_track = (int)CF(F_IQ_SHIFT, 0);
  int dc_sum = (int)CF(F_DC_ACQ_SHIFT, 0) + fe.gear_step;
  int iq_sum = (int)CF(F_IQ_ACQ_SHIFT, 0) + fe.gear_step;
  int dc_shift = fe.gear_tracking || dc_sum >= dc_track ? dc_track : dc_sum;
  int iq_shift = fe.gear_tracking || iq_sum >= iq_track ? iq_track : iq_sum;
  front_rec_t *rd = &fe.rec[(t - (1 + b) + RING) % RING];
  int gear_step_next = fe.gear_step, gear_tracking_next = fe.gear_tracking;
  int64_t gear_count_next = fe.gear_count;
  if (CF(F_GEAR_RESTART, 0) || restart) {
    gear_step_next = 0;
    gear_count_next = 0;
    gear_tracking_next = 0;
  } else if (!fe.gear_tracking && dc_sum >= dc_track && iq_sum >= iq_track) {
    gear_tracking_next = 1;
  } else if (t >= 1 + b && rd->valid && !hold && !fe.gear_tracking) {
    int64_t last = ((int64_t)1 << (CF(F_GEAR_DWELL, 0) + fe.gear_step)) - 1;
    if (fe.gear_count >= last) {
      gear_step_next = fe.gear_step + 1;
      gear_count_next = 0;
    } else {
      gear_count_next = fe.gear_count + 1;
    }
  }

  // loop accumulators for the next cycle
  int64_t dc_next[2] = {fe.dc[0], fe.dc[1]}, gain_next = fe.gain, phase_next = fe.phase,
          agc_next = fe.agc;
  int64_t lo32 = -((int64_t)1 << 31), hi32 = ((int64_t)1 << 31) - 1;
  // a hold that runs out adds the mean residual of its first 4,096 vectors
  int jump = hold && fe.fade.hold == FADE_HOLD_LAST && fe.mean_count == 4096 && !CF(F_DC_FREEZE, 0);
  if (CF(F_DC_OVERRIDE, 0)) {
    dc_next[0] = CF(F_DC_RE, 1) * 65536;
    dc_next[1] = CF(F_DC_IM, 1) * 65536;
  } else if (jump) {
    for (int c = 0; c < 2; c++) {
      int64_t m = (int64_t)(int16_t)(uint16_t)floor_shift(fe.mean[c] + ((int64_t)1 << (11 + b)), 12 + b);
      dc_next[c] = clamp64(fe.dc[c] + m * 65536, lo32, hi32);
    }
  } else if (!CF(F_DC_FREEZE, 0) && !hold && t >= 1 + b && rd->valid) {
    for (int c = 0; c < 2; c++) {
      int64_t s = 0;
      for (int l = 0; l < lanes; l++) s += rd->u[l][c];
      dc_next[c] = clamp64(fe.dc[c] + floor_shift(s, dc_shift - 8), lo32, hi32);
    }
  }
  front_rec_t *ri = &fe.rec[(t - (5 + b) + RING) % RING];
  if (CF(F_IQ_OVERRIDE, 0)) {
    gain_next = CF(F_IQ_GAIN, 1) * 65536;
    phase_next = CF(F_IQ_PHASE, 1) * 65536;
  } else if (!CF(F_IQ_FREEZE, 0) && !hold && t >= 5 + b && ri->valid) {
    int64_t sg = 0, sp = 0;
    for (int l = 0; l < lanes; l++) {
      int vi = ri->v[l][0], vq = ri->v[l][1];
      sg += llabs(vi) - llabs(vq);
      sp += vi >= 0 ? -vq : vq;
      sp += vq >= 0 ? -vi : vi;
    }
    int shift = iq_shift - 8;
    gain_next = clamp64(fe.gain + floor_shift(sg, shift), lo32, hi32);
    phase_next = clamp64(fe.phase + floor_shift(sp, shift), lo32, hi32);
  }
  if (CF(F_AGC_OVERRIDE, 0)) {
    agc_next = CF(F_AGC_GAIN, 0) * 65536;
  } else if (!CF(F_AGC_FREEZE, 0) && decided && !fe.fade.fade) {
    agc_next = clamp64(fe.agc + floor_shift(target - power, (int)CF(F_AGC_SHIFT, 0)), 0, 0xFFFFFFFFll);
  }
#undef CF
  if (!hold) {
    fe.mean_count = 0;
    fe.mean[0] = fe.mean[1] = 0;
  } else if (t >= 1 + b && rd->valid && fe.mean_count < 4096) {
    fe.mean_count++;
    for (int c = 0; c < 2; c++)
      for (int l = 0; l < lanes; l++) fe.mean[c] += rd->u[l][c];
  }
  fe.gear_step = gear_step_next;
  fe.gear_count = gear_count_next;
  fe.gear_tracking = gear_tracking_next;
  fe.dc[0] = dc_next[0];
  fe.dc[1] = dc_next[1];
  fe.gain = gain_next;
  fe.phase = phase_next;
  fe.agc = agc_next;
  fe.cycle = t + 1;
  return out_valid;
}

// derotator
static const int derot_widths[4] = {32, 32, 1, 1};

typedef struct {
  int valid;
  int32_t freq;
  int y[MAX_LANES][2];
} derot_rec_t;

static struct {
  int64_t cycle;
  int64_t ramp_acc;
  uint32_t phase;
  derot_rec_t rec[RING];
} dr;

static void phasor(uint32_t theta, int64_t *pi, int64_t *pq) {
  static int table_c[64], table_s[64], ready;
  if (!ready) {
    for (int c = 0; c < 64; c++) {
      table_c[c] = (int)llround(16384.0 * cos(2 * M_PI * (c + 0.5) / 256));
      table_s[c] = (int)llround(16384.0 * sin(2 * M_PI * (c + 0.5) / 256));
    }
    ready = 1;
  }
  int q = theta >> 30, c = (theta >> 24) & 63, k = (theta >> 16) & 255;
  int64_t cq, sq;
  switch (q) {
    case 0: cq = table_c[c]; sq = table_s[c]; break;
    case 1: cq = -table_s[c]; sq = table_c[c]; break;
    case 2: cq = -table_c[c]; sq = -table_s[c]; break;
    default: cq = table_s[c]; sq = -table_c[c]; break;
  }
  int64_t e = floor_shift(12868 * (int64_t)(k - 128) + 128, 8);
  *pi = cq - floor_shift(sq * e + (1 << 18), 19);
  *pq = sq + floor_shift(cq * e + (1 << 18), 19);
}

int rdm_dpi_derot(int lanes, int rst_n, const svBitVecVal *cfg, int fll, int rescale,
                  int rescale_shift, int valid, const svBitVecVal *vec, svBitVecVal *out_vec,
                  int *out_freq) {
  int64_t t = dr.cycle;
  memset(out_vec, 0, 48);
  *out_freq = 0;
  if (!rst_n) {
    memset(&dr, 0, sizeof(dr));
    dr.cycle = t + 1;
    return 0;
  }
  derot_rec_t *out = &dr.rec[(t - 11 + RING) % RING];
  int out_valid = t >= 11 && out->valid;
  if (out_valid) {
    put_vec(out_vec, lanes, out->y);
    *out_freq = out->freq;
  }

  derot_rec_t *r = &dr.rec[t % RING];
  memset(r, 0, sizeof(*r));
  int64_t freq = field(cfg, derot_widths, 4, 0, 1), ramp = field(cfg, derot_widths, 4, 1, 1);
  int ramp_en = (int)field(cfg, derot_widths, 4, 2, 0), ramp_clear = (int)field(cfg, derot_widths, 4, 3, 0);
  if (valid) {
    int x[MAX_LANES][2];
    get_vec(vec, lanes, x);
    int32_t f = (int32_t)sat(freq + (dr.ramp_acc >> RAMP_FRAC_W) + fll, 32);
    uint32_t base = dr.phase;
    dr.phase = base + (uint32_t)lanes * (uint32_t)f;
    r->valid = 1;
    r->freq = f;
    for (int l = 0; l < lanes; l++) {
      int64_t pi, pq;
      phasor(base + (uint32_t)l * (uint32_t)f, &pi, &pq);
      r->y[l][0] = (int)sat(floor_shift(x[l][0] * pi + x[l][1] * pq + (1 << 13), 14), 12);
      r->y[l][1] = (int)sat(floor_shift(x[l][1] * pi - x[l][0] * pq + (1 << 13), 14), 12);
    }
  }
  // a rescale takes the place of the ramp update of its cycle
  int shift = (int)(int8_t)(uint8_t)(rescale_shift << 4) >> 4;
  if (ramp_clear)
    dr.ramp_acc = 0;
  else if (rescale)
    dr.ramp_acc = shift >= 0 ? sat(dr.ramp_acc * ((int64_t)1 << shift), 32 + RAMP_FRAC_W)
                             : (dr.ramp_acc + ((int64_t)1 << (-shift - 1))) >> -shift;
  else if (valid && ramp_en)
    dr.ramp_acc = sat(dr.ramp_acc + ramp, 32 + RAMP_FRAC_W);
  dr.cycle = t + 1;
  return out_valid;
}

// matched filter
// mfilt_cfg_t holds the 25 coefficients above the gain controls
typedef struct {
  int valid;
  int line[2][48 + MAX_LANES];
  int z[MAX_LANES][2];
  int y[MAX_LANES][2];
  uint32_t freq;
} mfilt_rec_t;

static struct {
  int64_t cycle;
  int hist[48][2];
  int64_t acc;
  int last_target;
  fade_state_t fade;
  mfilt_rec_t rec[RING];
} mf;

int rdm_dpi_mfilt(int lanes, int rst_n, const svBitVecVal *cfg, int valid, const svBitVecVal *vec,
                  int freq, svBitVecVal *out_vec, int *out_freq) {
  int b = log2_lanes(lanes);
  int64_t t = mf.cycle;
  memset(out_vec, 0, 48);
  *out_freq = 0;
  // gain controls sit below the coefficients
  int agc_target = (int)get_bits(cfg, 0, 16), agc_gain = (int)get_bits(cfg, 16, 16);
  if (!rst_n) {
    memset(&mf, 0, sizeof(mf));
    mf.acc = (int64_t)1 << 28;
    mf.last_target = agc_target;
    mf.cycle = t + 1;
    return 0;
  }
  int agc_shift = (int)get_bits(cfg, 32, 4), agc_override = (int)get_bits(cfg, 36, 1);
  int agc_freeze = (int)get_bits(cfg, 37, 1);
  int64_t coef[25];
  for (int i = 0; i < 25; i++) coef[i] = get_signed(cfg, 38 + 16 * i, 16);

  mfilt_rec_t *out = &mf.rec[(t - 10 + RING) % RING];
  int out_valid = t >= 10 && out->valid;
  if (out_valid) {
    put_vec(out_vec, lanes, out->y);
    *out_freq = (int)out->freq;
  }

  mfilt_rec_t *r = &mf.rec[t % RING];
  memset(r, 0, sizeof(*r));
  if (valid) {
    int x[MAX_LANES][2];
    get_vec(vec, lanes, x);
    r->valid = 1;
    r->freq = (uint32_t)freq;
    for (int c = 0; c < 2; c++) {
      int *line = r->line[c];
      for (int i = 0; i < 48; i++) line[i] = mf.hist[i][c];
      for (int l = 0; l < lanes; l++) line[48 + l] = x[l][c];
      for (int i = 0; i < 48; i++) mf.hist[i][c] = line[i + lanes];
    }
  }

  // coefficients are read in the cycle after the vector enters
  mfilt_rec_t *rz = &mf.rec[(t - 1 + RING) % RING];
  if (t >= 1 && rz->valid) {
    for (int c = 0; c < 2; c++) {
      const int *line = rz->line[c];
      for (int l = 0; l < lanes; l++) {
        // x[n - i] is line[48 + l - i]
        int64_t s = coef[24] * line[48 + l - 24];
        for (int i = 0; i < 24; i++) s += coef[i] * (line[48 + l - i] + line[48 + l - 48 + i]);
        rz->z[l][c] = (int)sat(floor_shift(s + (1 << 12), 13), 16);
      }
    }
  }
  mfilt_rec_t *rg = &mf.rec[(t - 8 + RING) % RING];
  if (t >= 8 && rg->valid) {
    int64_t g = (int64_t)(((uint64_t)mf.acc >> 16) & 0xFFFF);
    for (int l = 0; l < lanes; l++)
      for (int c = 0; c < 2; c++) rg->y[l][c] = (int)sat(floor_shift(g * rg->z[l][c] + (1 << 13), 14), 12);
  }

  // the target is read one cycle before the shift, and a fade leaves the gain alone
  int64_t next = mf.acc;
  mfilt_rec_t *ra = &mf.rec[(t - (13 + b) + RING) % RING];
  int64_t target = (int64_t)lanes * 128 * mf.last_target, power = 0;
  int decided = t >= 13 + b && ra->valid;
  if (decided)
    for (int l = 0; l < lanes; l++)
      power += (int64_t)ra->y[l][0] * ra->y[l][0] + (int64_t)ra->y[l][1] * ra->y[l][1];
  fade_next(&mf.fade, decided, power, target);
  if (agc_override) {
    next = (int64_t)agc_gain * 65536;
  } else if (!agc_freeze && decided && !mf.fade.fade) {
    next = clamp64(mf.acc + floor_shift(target - power, agc_shift), 0, 0xFFFFFFFFll);
  }
  mf.acc = next;
  mf.last_target = agc_target;
  mf.cycle = t + 1;
  return out_valid;
}

int rdm_dpi_mfilt_gain(void) { return (int)(((uint64_t)mf.acc >> 16) & 0xFFFF); }

// interpolation controller
static struct {
  int held;
  int primed;
  int coast;
  int since, interval, period, period_ok;
  uint64_t inc, lost;
  uint64_t hold;
  int hold_ok;
  uint64_t hold_mult[MAX_LANES + 1];
  uint64_t tau;
  int par;
  int64_t s_reg[2];
  int k_reg[2];
  int64_t m_reg[2][MAX_LANES + 1];
  int km_reg[2];
  // rate switch: request state, step, strobe number and distance
  int sw_state;
  int sw_edges;
  uint64_t sw_step;
  uint64_t applied_step;
  uint32_t sw_strobe;
  int32_t dist;
  int applied;
  int use_b;
  uint64_t last_step;
  int switch_reg;
  int last_switch;
  // outputs held in the current cycle
  int place_valid;
  int count;
  int parity;
  int base[MAX_LANES];
  int mu[MAX_LANES];
  uint32_t vec_seq;
  uint32_t strobe_cnt;
  int clamp;
  int switch_done;
  int cycle_placed;
  // window sum
  int64_t inc_hist[64];
  int64_t wsum;
  int64_t cycle;
} ic;

enum { SW_IDLE, SW_LOADED, SW_COUNTING };

#define ICTL_HOLD_SHIFT 14

// tau and the parity over a vector whose instants are not placed
static void ictl_coast(int lanes, int use_b) {
  const int64_t *ma = use_b ? ic.m_reg[1] : ic.m_reg[0];
  uint64_t limit = (uint64_t)lanes << 32;
  int n = 1;
  while (ic.tau + (uint64_t)ma[n] < limit) n++;
  ic.tau = ic.tau + (uint64_t)ma[n] - limit;
  ic.par ^= n & 1;
}

int rdm_dpi_ictl(int lanes, int win, int rst_n, const svBitVecVal *step_v, int valid,
                 const svBitVecVal *corr_v, int dropout, int sw, const svBitVecVal *sw_step_v,
                 int sw_strobe, int *count, int *parity, svBitVecVal *base, svBitVecVal *mu,
                 int *vec_seq, int *strobe_cnt, int *clamp, svBitVecVal *wsum, int *switch_done) {
  int bits = log2_lanes(lanes);
  uint64_t step = get_bits(step_v, 0, 34);
  uint64_t sw_step_in = get_bits(sw_step_v, 0, 34);
  int64_t corr = get_signed(corr_v, 0, 64);
  memset(base, 0, 8);
  memset(mu, 0, 32);

  // outputs of this cycle
  int out_valid = ic.place_valid;
  *count = ic.count;
  *parity = ic.parity;
  *vec_seq = (int)ic.vec_seq;
  *strobe_cnt = (int)ic.strobe_cnt;
  *clamp = ic.clamp;
  *switch_done = ic.switch_done;
  for (int j = 0; j < lanes; j++) {
    put_bits(base, bits * j, bits, (uint64_t)ic.base[j]);
    put_bits(mu, 16 * j, 16, (uint64_t)ic.mu[j]);
  }
  put_bits(wsum, 0, 64, (uint64_t)ic.wsum);

  // step pipeline runs in every clock, reset or not, for the active and the switch step
  uint64_t h[2] = {ic.applied ? ic.applied_step : step, ic.sw_step};
  int64_t m_next[2][MAX_LANES + 1];
  int64_t s_next[2];
  int k_next[2], km_next[2];
  for (int x = 0; x < 2; x++) {
    for (int j = 0; j <= lanes; j++) m_next[x][j] = (int64_t)j * ic.s_reg[x];
    km_next[x] = ic.k_reg[x];
    int64_t sum = (int64_t)h[x] + corr;
    int64_t lo = (int64_t)1 << 32, hi = (int64_t)5 << 31;
    s_next[x] = clamp64(sum, lo, hi);
    k_next[x] = s_next[x] != sum;
  }

  if (!rst_n) {
    int64_t s[2], m[2][MAX_LANES + 1];
    int k[2], km[2];
    memcpy(s, ic.s_reg, sizeof(s));
    memcpy(k, ic.k_reg, sizeof(k));
    memcpy(m, ic.m_reg, sizeof(m));
    memcpy(km, ic.km_reg, sizeof(km));
    memset(&ic, 0, sizeof(ic));
    memcpy(ic.s_reg, s, sizeof(s));
    memcpy(ic.k_reg, k, sizeof(k));
    memcpy(ic.m_reg, m, sizeof(m));
    memcpy(ic.km_reg, km, sizeof(km));
    ic.last_step = step;
  } else {
    // window sum of the increments of the placements on the outputs
    int64_t inc = (ic.place_valid ? ic.count : 0) * corr;
    int64_t old = ic.inc_hist[(ic.cycle - win + 64 * 1024) % 64];
    ic.inc_hist[ic.cycle % 64] = inc;
    ic.wsum += inc - old;
    ic.cycle++;

    uint64_t hold_mult_next[MAX_LANES + 1];
    for (int j = 0; j <= lanes; j++) hold_mult_next[j] = (ic.hold >> ICTL_HOLD_SHIFT) * (uint64_t)j;
    int hold_ok_in = ic.hold_ok;

    uint32_t n_a = ic.strobe_cnt + (uint32_t)ic.count;
    int use_b = ic.use_b > 0;
    if (ic.use_b > 0) ic.use_b--;

    // vector period, time lost beyond it modulo two steps, and the rejoin after a dropout
    const int64_t *mo = use_b ? ic.m_reg[1] : ic.m_reg[0];
    int interval = ic.since + 1;
    int overdue = !valid && ic.period_ok && ic.hold_ok && ic.since >= ic.period - 1;
    int rejoin = valid && ic.coast && !ic.held && !dropout;
    uint64_t rejoin_tau = 0;
    int rejoin_flip = 0;
    for (int j = 3; j >= 0; j--) {
      int64_t moved = (int64_t)(ic.tau + ic.hold_mult[j]) - (int64_t)ic.lost;
      if (moved >= 0) {
        rejoin_tau = (uint64_t)moved;
        rejoin_flip = j & 1;
      }
    }
    if (valid) {
      for (int k = 0; k <= 5; k++)
        if (interval == 1 << k && interval == ic.interval) {
          ic.period = interval;
          ic.period_ok = 1;
          ic.inc = ((uint64_t)lanes << 32) >> k;
        }
      ic.interval = interval;
      ic.since = 0;
      ic.lost = 0;
    } else {
      if (ic.since < 63) ic.since++;
      if (overdue) {
        uint64_t sum = ic.lost + ic.inc;
        ic.lost = sum;
        for (int j = 1; j <= lanes / 2; j++)
          if (sum >= ic.hold_mult[2 * j]) ic.lost = sum - ic.hold_mult[2 * j];
      }
    }
    int applied_now = 0;

    // the request level of this clock is the port value of the clock before
    int sw_now = ic.switch_reg;
    int withdraw = ic.sw_state != SW_IDLE && (!sw_now || dropout);

    // placement registered at this edge
    ic.place_valid = 0;
    ic.switch_done = 0;
    int placed = 0, n = 0;
    if (dropout) {
      // the held vector is discarded, but its instants still advance tau and the parity
      if (ic.held) ictl_coast(lanes, use_b);
      ic.held = valid;
      ic.primed = 0;
      ic.coast = 1;
    } else if (valid) {
      if (!ic.held) {
        ic.held = 1;
        if (rejoin) {
          ic.tau = rejoin_tau;
          ic.par ^= rejoin_flip;
        }
      } else if (!ic.primed) {
        // the held vector's window reaches into undefined or stale samples
        ic.primed = 1;
        ic.strobe_cnt = ic.vec_seq == 0 && ic.count == 0 && !ic.cycle_placed ? 0 : n_a;
        ic.vec_seq = ic.cycle_placed ? ic.vec_seq + 1 : 0;
        ic.cycle_placed = 1;
        ic.place_valid = 1;
        ic.count = 0;
        ic.parity = ic.par;
        ic.clamp = 0;
        for (int j = 0; j < lanes; j++) ic.base[j] = ic.mu[j] = 0;
        placed = 1;
        if (ic.coast) ictl_coast(lanes, use_b);
        ic.coast = 0;
      } else {
        const int64_t *ma = use_b ? ic.m_reg[1] : ic.m_reg[0];
        int ka = use_b ? ic.km_reg[1] : ic.km_reg[0];
        int js = lanes;
        if (ic.sw_state == SW_COUNTING && ic.sw_edges >= 1 && sw_now) {
          if (ic.dist < 0) js = 0;
          else if (ic.dist < lanes) js = ic.dist;
        }
        uint64_t limit = (uint64_t)lanes << 32;
        uint64_t p[MAX_LANES + 1];
        for (int j = 0; j <= lanes; j++)
          p[j] = j <= js ? ic.tau + (uint64_t)ma[j]
                         : ic.tau + (uint64_t)ma[js] + (uint64_t)ic.m_reg[1][j - js];
        for (int j = 1; j <= lanes; j++)
          if (p[j] >= limit) {
            n = j;
            break;
          }
        int switched = js < n;
        ic.strobe_cnt += ic.count;
        ic.vec_seq++;
        ic.place_valid = 1;
        ic.count = n;
        ic.parity = ic.par;
        ic.clamp = (js > 0 && ka) || (switched && ic.km_reg[1]);
        for (int j = 0; j < lanes; j++) {
          ic.base[j] = j < n ? (int)(p[j] >> 32) : 0;
          ic.mu[j] = j < n ? (int)((p[j] >> 16) & 0xFFFF) : 0;
        }
        ic.tau = p[n] - limit;
        ic.par ^= n & 1;
        placed = 1;
        if (!switched) {
          uint64_t placed_step = (uint64_t)ma[1];
          ic.hold = hold_ok_in ? ic.hold + placed_step - (ic.hold >> ICTL_HOLD_SHIFT)
                               : h[0] << ICTL_HOLD_SHIFT;
          ic.hold_ok = 1;
        }
        if (switched) {
          ic.switch_done = 1;
          applied_now = 1;
        }
      }
    }

    // rate switch request and distance
    if (ic.sw_state == SW_COUNTING) {
      if (placed) ic.dist -= n;
      ic.sw_edges++;
      if (applied_now) ic.sw_state = SW_IDLE;
    } else if (ic.sw_state == SW_LOADED) {
      ic.dist = (int32_t)(ic.sw_strobe - n_a - (uint32_t)(placed ? n : 0));
      ic.sw_state = SW_COUNTING;
      ic.sw_edges = 0;
    }
    // a fall of the request or a dropout drops a switch not yet applied
    if (withdraw) ic.sw_state = SW_IDLE;
    if (sw_now && !ic.last_switch && ic.sw_state == SW_IDLE && !applied_now && !withdraw &&
        !dropout) {
      ic.sw_state = SW_LOADED;
      ic.sw_step = sw_step_in;
      ic.sw_strobe = (uint32_t)sw_strobe;
    }
    if (applied_now) {
      ic.applied = 1;
      ic.applied_step = ic.sw_step;
      ic.use_b = 2;
    } else if (step != ic.last_step) {
      ic.applied = 0;
    }
    // a new step starts a new average
    if (applied_now || step != ic.last_step) ic.hold_ok = 0;
    memcpy(ic.hold_mult, hold_mult_next, sizeof(hold_mult_next));
  }
  ic.last_step = step;
  ic.last_switch = rst_n ? ic.switch_reg : 0;
  ic.switch_reg = rst_n ? sw : 0;
  memcpy(ic.m_reg, m_next, sizeof(m_next));
  memcpy(ic.km_reg, km_next, sizeof(km_next));
  memcpy(ic.s_reg, s_next, sizeof(s_next));
  memcpy(ic.k_reg, k_next, sizeof(k_next));
  return out_valid;
}

// interpolator
static const int farrow[4][8] = {
    {0, 0, 0, 16384, 0, 0, 0, 0},
    {-404, 2730, -11835, -2494, 16417, -5952, 1838, -308},
    {474, -3476, 17432, -27593, 14016, -237, -795, 185},
    {-66, 723, -5554, 13684, -14087, 6243, -1070, 127}};

typedef struct {
  int valid;
  int count;
  int parity;
  uint32_t freq;
  int pts[MAX_LANES][2];
} interp_rec_t;

static struct {
  int64_t cycle;
  int prev[3][2];
  int cur[MAX_LANES][2];
  int next[MAX_LANES][2];
  uint32_t cur_freq;
  uint32_t next_freq;
  interp_rec_t rec[RING];
} ip;

int rdm_dpi_interp(int lanes, int rst_n, int valid, const svBitVecVal *vec, int freq,
                   int place_valid, int count, int parity, const svBitVecVal *base,
                   const svBitVecVal *mu, int *out_count, int *out_parity, svBitVecVal *out_pts,
                   int *out_freq) {
  int bits = log2_lanes(lanes);
  int64_t t = ip.cycle;
  memset(out_pts, 0, 64);
  *out_count = *out_parity = *out_freq = 0;
  if (!rst_n) {
    for (int i = 0; i < RING; i++) ip.rec[i].valid = 0;
    ip.cycle = t + 1;
    return 0;
  }
  interp_rec_t *out = &ip.rec[(t - 10 + RING) % RING];
  int out_valid = t >= 10 && out->valid;
  if (out_valid) {
    *out_count = out->count;
    *out_parity = out->parity;
    *out_freq = (int)out->freq;
    put_pts(out_pts, out->count, out->pts);
  }

  interp_rec_t *r = &ip.rec[t % RING];
  r->valid = 0;
  if (place_valid) {
    int w[MAX_LANES + 7][2];
    for (int i = 0; i < 3; i++) memcpy(w[i], ip.prev[i], sizeof(w[i]));
    for (int n = 0; n < lanes; n++) memcpy(w[3 + n], ip.cur[n], sizeof(w[0]));
    for (int i = 0; i < 4; i++) memcpy(w[lanes + 3 + i], ip.next[i], sizeof(w[0]));
    r->valid = 1;
    r->count = count;
    r->parity = parity;
    r->freq = ip.cur_freq;
    for (int j = 0; j < count && j < lanes; j++) {
      int m = (int)get_bits(base, bits * j, bits);
      int64_t u = (int64_t)get_bits(mu, 16 * j, 16);
      for (int c = 0; c < 2; c++) {
        int64_t br[4];
        for (int b = 1; b < 4; b++) {
          br[b] = 1 << 11;
          for (int k = 0; k < 8; k++) br[b] += (int64_t)farrow[b][k] * w[m + k][c];
        }
        br[0] = (int64_t)w[m + 3][c] * 16384 + (1 << 10);
        int64_t q3 = br[3] >> 12;
        int64_t q2 = (((q3 * u) >> 4) + br[2]) >> 12;
        int64_t q1 = (((q2 * u) >> 4) + br[1]) >> 12;
        r->pts[j][c] = (int)((((q1 * u) >> 4) + br[0]) >> 11);
      }
    }
  }

  // window registers shift on a valid vector
  if (valid) {
    int x[MAX_LANES][2];
    get_vec(vec, lanes, x);
    for (int i = 0; i < 3; i++) memcpy(ip.prev[i], ip.cur[lanes - 3 + i], sizeof(ip.prev[i]));
    memcpy(ip.cur, ip.next, sizeof(ip.cur));
    memcpy(ip.next, x, sizeof(ip.next));
    ip.cur_freq = ip.next_freq;
    ip.next_freq = (uint32_t)freq;
  }
  ip.cycle = t + 1;
  return out_valid;
}

// timing detector, the configuration in this layout whatever the package holds (bit 0 of
// the form slot selects the per-clock average, its other bits are unused)
static const int ted_widths[11] = {16, 6, 16, 6, 16, 16, 1, 1, 4, 16, 16};
enum { T_KP_MANT, T_KP_EXP, T_KI_MANT, T_KI_EXP, T_FORM, T_COMP_SD, T_HOLD, T_CLEAR, T_LOCK_WIN, T_LOCK_ON, T_LOCK_OFF };

// round(2^16 / n) for the n errors of a moving-sum window, n = 1 to 16
static const int64_t ted_recip[17] = {65536, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                      7282,  6554,  5958,  5461,  5041,  4681,  4369,  4096};

static struct {
  int64_t cycle;
  int on[2];
  int mid[2];
  int have_on;
  int upd_valid[RING];
  int64_t upd_s[RING];
  int upd_n[RING];
  int64_t upd_e[RING];
  int64_t upd_sum[RING];
  int64_t hist[16];
  int hist_pos;
  int counts[16];
  int count_pos;
  wide_t p;
  wide_t i;
  int64_t corr;
} td;

static wide_t sat_wide(wide_t x, int bits) {
  wide_t hi = ((wide_t)1 << (bits - 1)) - 1, lo = -((wide_t)1 << (bits - 1));
  return x > hi ? hi : x < lo ? lo : x;
}

static wide_t floor_shift_wide(wide_t x, int s) { return x >> s; }

int64_t rdm_dpi_ted(int lanes, int rst_n, const svBitVecVal *cfg, int hold_in, int dropout_start,
                    int dropout_active, int valid, int count, int parity, const svBitVecVal *pts,
                    const svBitVecVal *wsum_v) {
  int64_t t = td.cycle;
  int64_t out = td.corr;
  if (count > lanes) count = lanes;
  if (!rst_n) {
    memset(&td, 0, sizeof(td));
    td.cycle = t + 1;
    return 0;
  }
#define TC(i) field(cfg, ted_widths, 11, i, 0)
  // errors of the vector, summed, due at the integrator 8 clocks on
  td.upd_valid[t % RING] = 0;
  td.upd_e[t % RING] = 0;
  if (valid && count > 0) {
    int y[MAX_LANES][2];
    get_pts(pts, count, y);
    int64_t s = 0;
    int n = 0;
    for (int j = 0; j < count; j++) {
      if (((j + parity) & 1) != 0) continue;
      const int *m = j >= 1 ? y[j - 1] : td.mid;
      const int *p = j >= 2 ? y[j - 2] : td.on;
      if (j >= 2 || td.have_on) {
        s += (int64_t)m[0] * (p[0] - y[j][0]) + (int64_t)m[1] * (p[1] - y[j][1]);
        n++;
      }
    }
    for (int j = 0; j < count; j++) {
      if (((j + parity) & 1) == 0) {
        td.on[0] = y[j][0];
        td.on[1] = y[j][1];
        td.have_on = 1;
      } else {
        td.mid[0] = y[j][0];
        td.mid[1] = y[j][1];
      }
    }
    if (n > 0) {
      td.upd_valid[t % RING] = 1;
      td.upd_s[t % RING] = s;
      td.upd_n[t % RING] = n;
    }
  }

  // vector error, scaled by the form read three clocks after the vector; the average divides
  // by the mean count of the moving-sum window, whose counts enter at the same edge
  int m_len = 32 / lanes, m_bits = m_len == 2 ? 1 : m_len == 4 ? 2 : m_len == 8 ? 3 : 0;
  int64_t due_s = t - 3;
  if (due_s >= 0 && td.upd_valid[due_s % RING]) {
    int n = td.upd_n[due_s % RING], total = n, fill = 1;
    for (int k = 0; k < m_len - 1; k++) {
      total += td.counts[k];
      fill += td.counts[k] > 0;
    }
    int64_t r = 4096;
    if ((TC(T_FORM) & 1) && total <= 16) r = (fill * ted_recip[total] + 8) >> 4;
    td.upd_e[due_s % RING] = (td.upd_s[due_s % RING] * r + ((int64_t)1 << 21)) >> 22;
    td.counts[td.count_pos] = n;
    td.count_pos = (td.count_pos + 1) % (m_len - 1);
  }

  // moving sum of the last M vector errors at stage 5, M = 32 / lanes
  int64_t due_e = t - 4;
  if (due_e >= 0 && td.upd_valid[due_e % RING]) {
    td.hist[td.hist_pos] = td.upd_e[due_e % RING];
    td.hist_pos = (td.hist_pos + 1) % m_len;
    int64_t sum = 0;
    for (int k = 0; k < m_len; k++) sum += td.hist[k];
    td.upd_sum[due_e % RING] = sum;
  }

  // correction from this cycle's state
  int64_t w = (int64_t)get_bits(wsum_v, 0, 64);
  int sd = (int)TC(T_COMP_SD);
  int64_t d = 0;
  for (int k = 0; k < 3; k++) {
    int digit = (sd >> (5 * k)) & 31;
    int shift = digit & 15;
    if (shift == 0) continue;
    int64_t part = w >> shift;
    d += (digit & 16) ? -part : part;
  }
  td.corr = (int64_t)sat_wide(floor_shift_wide(td.p + td.i, 16) - d, 34);

  // integrator update at this edge for the vector of seven clocks ago
  int64_t due = t - 7;
  int held = TC(T_HOLD) || hold_in || dropout_active;
  if (TC(T_CLEAR)) {
    td.p = td.i = 0;
  } else if (due >= 0 && td.upd_valid[due % RING]) {
    wide_t e = td.upd_e[due % RING];
    wide_t sum = td.upd_sum[due % RING];
    wide_t a = sat_wide((sum * (wide_t)TC(T_KP_MANT) * ((wide_t)1 << 32)) >>
                            (TC(T_KP_EXP) + m_bits), 50);
    wide_t b = sat_wide((e * (wide_t)TC(T_KI_MANT) * ((wide_t)1 << 32)) >> TC(T_KI_EXP), 50);
    if (held) {
      td.p = 0;
    } else {
      td.p = a;
      td.i = sat_wide(td.i + b, 50);
    }
  } else if (dropout_start) {
    td.p = 0;
  }

  // the error history and the carried on-time flag do not span a dropout
  if (TC(T_CLEAR) || dropout_active) {
    memset(td.hist, 0, sizeof(td.hist));
    memset(td.counts, 0, sizeof(td.counts));
  }
  if (dropout_active) td.have_on = 0;
#undef TC
  td.cycle = t + 1;
  return out;
}

// compactor
#define COMPACT_FLUSH_WORDS 320

typedef struct {
  int valid;
  int pts[16][2];
  uint32_t freq;
  int keep_freq;
} compact_rec_t;

static struct {
  int64_t cycle;
  int pending;
  int pend_pt[2];
  uint32_t pend_freq;
  int fill;
  int buf_on[16][2];
  int buf_mid[16][2];
  uint32_t buf_freq[16];
  int64_t flush_from;
  int zero_words;
  uint32_t last_freq;
  compact_rec_t rec[RING];
} cp;

static void compact_word(int word_pts, int count, compact_rec_t *r) {
  memset(r, 0, sizeof(*r));
  r->valid = 1;
  r->freq = cp.buf_freq[0];
  r->keep_freq = count == 0;
  for (int s = 0; s < count; s++) {
    if (word_pts == 16) {
      memcpy(r->pts[2 * s], cp.buf_on[s], sizeof(r->pts[0]));
      memcpy(r->pts[2 * s + 1], cp.buf_mid[s], sizeof(r->pts[0]));
    } else {
      memcpy(r->pts[s], cp.buf_on[s], sizeof(r->pts[0]));
    }
  }
  for (int s = count; s < cp.fill; s++) {
    memcpy(cp.buf_on[s - count], cp.buf_on[s], sizeof(cp.buf_on[0]));
    memcpy(cp.buf_mid[s - count], cp.buf_mid[s], sizeof(cp.buf_mid[0]));
    cp.buf_freq[s - count] = cp.buf_freq[s];
  }
  cp.fill -= count;
}

int rdm_dpi_compact(int word_pts, int rst_n, int dropout_start, int valid, int count, int parity,
                    const svBitVecVal *pts, int freq, svBitVecVal *out_pts, int *out_freq) {
  int64_t t = cp.cycle;
  memset(out_pts, 0, 64);
  *out_freq = 0;
  if (!rst_n) {
    memset(&cp, 0, sizeof(cp));
    cp.flush_from = -1;
    cp.cycle = t + 1;
    return 0;
  }
  compact_rec_t *out = &cp.rec[t % RING];
  int out_valid = out->valid;
  if (out_valid) {
    if (!out->keep_freq) cp.last_freq = out->freq;
    put_pts(out_pts, word_pts, out->pts);
    *out_freq = (int)cp.last_freq;
  }
  out->valid = 0;

  // a vector's word leaves 2 clocks on, a flushed word 1 clock on
  if (valid) {
    cp.flush_from = -1;
    if (count > 0) {
      int y[MAX_LANES][2];
      get_pts(pts, count, y);
      for (int j = 0; j < count; j++) {
        if (((j & 1) ^ parity) == 0) {
          cp.pending = 1;
          memcpy(cp.pend_pt, y[j], sizeof(cp.pend_pt));
          cp.pend_freq = (uint32_t)freq;
        } else if (cp.pending) {
          memcpy(cp.buf_on[cp.fill], cp.pend_pt, sizeof(cp.pend_pt));
          memcpy(cp.buf_mid[cp.fill], y[j], sizeof(cp.pend_pt));
          cp.buf_freq[cp.fill] = cp.pend_freq;
          cp.fill++;
          cp.pending = 0;
        }
      }
      if (cp.fill >= 8) compact_word(word_pts, 8, &cp.rec[(t + 2) % RING]);
    }
  } else if (cp.flush_from >= 0 && t >= cp.flush_from) {
    compact_rec_t *r = &cp.rec[(t + 1) % RING];
    if (cp.fill > 0) {
      compact_word(word_pts, cp.fill >= 8 ? 8 : cp.fill, r);
    } else {
      compact_word(word_pts, 0, r);
      if (++cp.zero_words >= COMPACT_FLUSH_WORDS) cp.flush_from = -1;
    }
  }
  if (dropout_start) {
    // an on-time point left pending by the last vector leaves with a zero mid-symbol point
    if (!valid && cp.pending) {
      memcpy(cp.buf_on[cp.fill], cp.pend_pt, sizeof(cp.pend_pt));
      memset(cp.buf_mid[cp.fill], 0, sizeof(cp.buf_mid[0]));
      cp.buf_freq[cp.fill] = cp.pend_freq;
      cp.fill++;
    }
    cp.pending = 0;
    cp.flush_from = t + 1;
    cp.zero_words = 0;
  }
  cp.cycle = t + 1;
  return out_valid;
}

#ifdef __cplusplus
}
#endif
