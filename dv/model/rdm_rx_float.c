#include <math.h>
#include <string.h>

#include "rdm_model.h"

#define MF_MAX 129
#define BUF 256

static rdm_frx_cfg_t cfg;
static double taps[MF_MAX];
static rdm_cpx_t in[MF_MAX];
static rdm_cpx_t mf[BUF];
static int64_t in_count;
static int64_t mf_count;
static int mf_delay;

// timing loop
static double next_instant;
static int on_time;
static double kp;
static double ki;
static double integ;
static double half_step;
static rdm_cpx_t last_on;
static rdm_cpx_t last_mid;
static int have_on;

static rdm_frx_result_t res;
static double timing_sum;
static double timing_sq;

double rdm_qfunc(double x) { return 0.5 * erfc(x / M_SQRT2); }

// uncoded gray qpsk, each rail carries es/2 against n0/2
double rdm_qpsk_ber(double esn0_db) { return rdm_qfunc(sqrt(pow(10.0, esn0_db / 10.0))); }

double rdm_qpsk_esn0_for_ber(double ber) {
  double lo = -20.0, hi = 30.0;
  for (int i = 0; i < 100; i++) {
    double mid = 0.5 * (lo + hi);
    if (rdm_qpsk_ber(mid) > ber)
      lo = mid;
    else
      hi = mid;
  }
  return 0.5 * (lo + hi);
}

static double rc_pulse(double u, double a) {
  double s = fabs(u) < 1e-12 ? 1.0 : sin(M_PI * u) / (M_PI * u);
  double d = 1.0 - 4.0 * a * a * u * u;
  if (fabs(d) < 1e-9) return M_PI / 4.0 * s;
  return s * cos(M_PI * a * u) / d;
}

// gardner slope per sample of timing offset for unit qpsk, from the raised cosine
static double gardner_slope(double sps, double a) {
  rdm_rng_t rng;
  rdm_rng_seed(&rng, 99);
  enum { N = 4000, SPAN = 20 };
  static rdm_cpx_t s[N];
  for (int i = 0; i < N; i++) {
    s[i].re = (rdm_rng_next(&rng) >> 63) ? -M_SQRT1_2 : M_SQRT1_2;
    s[i].im = (rdm_rng_next(&rng) >> 63) ? -M_SQRT1_2 : M_SQRT1_2;
  }
  double d = 0.02;
  double e[2] = {0, 0};
  for (int side = 0; side < 2; side++) {
    double off = side ? d : -d;
    for (int k = SPAN + 1; k < N - SPAN; k++) {
      rdm_cpx_t y[3] = {{0, 0}, {0, 0}, {0, 0}};
      for (int p = 0; p < 3; p++) {
        double t = (k - 1) + 0.5 * p + off;
        for (int m = (int)t - SPAN; m <= (int)t + SPAN; m++) {
          double g = rc_pulse(t - m, a);
          y[p].re += g * s[m].re;
          y[p].im += g * s[m].im;
        }
      }
      e[side] += y[1].re * (y[0].re - y[2].re) + y[1].im * (y[0].im - y[2].im);
    }
  }
  return (e[1] - e[0]) / (N - 2 * SPAN - 1) / (2.0 * d * sps);
}

void rdm_frx_init(const rdm_frx_cfg_t *c) {
  cfg = *c;
  memset(&res, 0, sizeof(res));
  memset(in, 0, sizeof(in));
  timing_sum = timing_sq = 0.0;
  in_count = mf_count = 0;
  mf_delay = cfg.taps / 2;

  // matched filter normalized to unit symbol gain
  double energy = 0.0;
  for (int i = 0; i < cfg.taps; i++) {
    taps[i] = rdm_rrc((i - mf_delay) / cfg.sps, cfg.rolloff);
    energy += taps[i] * taps[i];
  }
  for (int i = 0; i < cfg.taps; i++) taps[i] /= energy * cfg.level;

  // pi loop, one update per symbol
  double slope = -gardner_slope(cfg.sps, cfg.rolloff);
  double theta = cfg.bnt / (cfg.zeta + 0.25 / cfg.zeta);
  double den = 1.0 + 2.0 * cfg.zeta * theta + theta * theta;
  kp = -4.0 * cfg.zeta * theta / den / slope;
  ki = -4.0 * theta * theta / den / slope;
  integ = 0.0;
  half_step = cfg.sps / 2.0;
  next_instant = mf_delay + 8.0;
  on_time = 1;
  have_on = 0;
}

static rdm_cpx_t interpolate(double t) {
  int64_t m = (int64_t)floor(t);
  double u = t - m;
  double w[4] = {-u * (u - 1) * (u - 2) / 6.0, (u + 1) * (u - 1) * (u - 2) / 2.0,
                 -(u + 1) * u * (u - 2) / 2.0, (u + 1) * u * (u - 1) / 6.0};
  rdm_cpx_t y = {0, 0};
  for (int i = 0; i < 4; i++) {
    rdm_cpx_t x = mf[(m - 1 + i) % BUF];
    y.re += w[i] * x.re;
    y.im += w[i] * x.im;
  }
  return y;
}

static void symbol(double t, rdm_cpx_t y) {
  double tc = t - mf_delay;
  double period = rdm_chan_symbol_period();
  int64_t k = (int64_t)floor((tc - rdm_chan_symbol_time(0)) / period + 0.5);
  double err = (tc - rdm_chan_symbol_time(k)) / period;
  res.symbols++;
  if (res.symbols <= cfg.skip) return;
  res.timing_count++;
  timing_sum += err;
  timing_sq += err * err;

  // bits with the carrier phase known
  int field, b0, b1;
  if (!rdm_chan_symbol_info(k, &field, &b0, &b1) || field != RDM_FLD_DATA) return;
  double phi = rdm_chan_carrier_phase(tc);
  double re = y.re * cos(phi) + y.im * sin(phi);
  double im = y.im * cos(phi) - y.re * sin(phi);
  res.bits += 2;
  res.bit_errors += (re < 0) != b0;
  res.bit_errors += (im < 0) != b1;
}

void rdm_frx_sample(int re, int im) {
  in[in_count % MF_MAX].re = re;
  in[in_count % MF_MAX].im = im;
  in_count++;
  if (in_count < cfg.taps) return;

  // matched filter output index n is input index n, delayed by mf_delay
  rdm_cpx_t y = {0, 0};
  for (int i = 0; i < cfg.taps; i++) {
    rdm_cpx_t x = in[(in_count - 1 - i) % MF_MAX];
    y.re += taps[i] * x.re;
    y.im += taps[i] * x.im;
  }
  mf[(in_count - 1) % BUF] = y;
  mf_count = in_count;

  // every instant whose window is complete
  while (next_instant + 3.0 < (double)mf_count) {
    rdm_cpx_t p = interpolate(next_instant);
    if (on_time) {
      if (have_on) {
        double e = last_mid.re * (last_on.re - p.re) + last_mid.im * (last_on.im - p.im);
        integ += ki * e;
        double u = kp * e + integ;
        half_step = cfg.sps / 2.0 - u / 2.0;
      }
      symbol(next_instant, p);
      last_on = p;
      have_on = 1;
    } else {
      last_mid = p;
    }
    on_time = !on_time;
    next_instant += half_step;
  }
}

void rdm_frx_clear(void) {
  int64_t symbols = res.symbols;
  memset(&res, 0, sizeof(res));
  res.symbols = symbols;
  timing_sum = timing_sq = 0.0;
}

void rdm_frx_result(rdm_frx_result_t *r) {
  *r = res;
  if (res.timing_count > 0) {
    r->timing_mean = timing_sum / res.timing_count;
    double var = timing_sq / res.timing_count - r->timing_mean * r->timing_mean;
    r->timing_rms = sqrt(var > 0 ? var : 0);
  }
}
