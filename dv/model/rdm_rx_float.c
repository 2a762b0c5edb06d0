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

// symmetric taps that null the cascade with the transmit pulse at the symbol instants in the
// least-squares sense, with small noise and stopband penalties, scaled to a unit peak
#define LS_SPAN 36
#define LS_HALF ((MF_MAX - 1) / 2)

void rdm_frx_mfilt(int taps_n, double sps, double rolloff, double *h) {
  int half = taps_n / 2, n = half + 1;
  static double a[2 * LS_SPAN + 1][LS_HALF + 1];
  static double gram[LS_HALF + 1][LS_HALF + 2];
  for (int k = -LS_SPAN; k <= LS_SPAN; k++)
    for (int p = 0; p < n; p++) {
      double v = rdm_rrc(k - p / sps, rolloff);
      if (p) v += rdm_rrc(k + p / sps, rolloff);
      a[k + LS_SPAN][p] = v;
    }
  for (int p = 0; p < n; p++)
    for (int q = 0; q < n; q++) {
      double g = 0.0;
      for (int k = -LS_SPAN; k <= LS_SPAN; k++)
        if (k) g += a[k + LS_SPAN][p] * a[k + LS_SPAN][q];
      g += p == q ? 1e-2 * (p ? 2.0 : 1.0) : 0.0;
      for (int i = 0; i < 200; i++) {
        double f = (1 + rolloff) / (2 * sps) + 0.02 + (0.5 - (1 + rolloff) / (2 * sps) - 0.02) * i / 199;
        double cp = p ? 2 * cos(2 * M_PI * f * p) : 1.0, cq = q ? 2 * cos(2 * M_PI * f * q) : 1.0;
        g += 1e-3 * cp * cq;
      }
      gram[p][q] = g;
    }
  for (int p = 0; p < n; p++) gram[p][n] = a[LS_SPAN][p];

  // gauss-jordan on the normal equations
  for (int c = 0; c < n; c++) {
    int piv = c;
    for (int r = c + 1; r < n; r++)
      if (fabs(gram[r][c]) > fabs(gram[piv][c])) piv = r;
    for (int j = 0; j <= n; j++) {
      double t = gram[c][j];
      gram[c][j] = gram[piv][j];
      gram[piv][j] = t;
    }
    for (int r = 0; r < n; r++) {
      if (r == c) continue;
      double f = gram[r][c] / gram[c][c];
      for (int j = c; j <= n; j++) gram[r][j] -= f * gram[c][j];
    }
  }
  double peak = 0.0;
  for (int p = 0; p < n; p++) peak += a[LS_SPAN][p] * gram[p][n] / gram[p][p];
  for (int p = 0; p < n; p++) {
    double v = gram[p][n] / gram[p][p] / peak;
    h[half + p] = h[half - p] = v;
  }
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
  rdm_frx_mfilt(cfg.taps, cfg.sps, cfg.rolloff, taps);
  for (int i = 0; i < cfg.taps; i++) taps[i] /= cfg.level;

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

  // bits with the carrier phase known, and the error against the channel's symbol
  int field, b0, b1;
  if (!rdm_chan_symbol_info(k, &field, &b0, &b1) || field != RDM_FLD_DATA) return;
  double phi = rdm_chan_carrier_phase(tc);
  double re = y.re * cos(phi) + y.im * sin(phi);
  double im = y.im * cos(phi) - y.re * sin(phi);
  const rdm_cpx_t *x = rdm_chan_symbol(k, &field);
  if (x) {
    res.mer_sig += x->re * x->re + x->im * x->im;
    res.mer_err += (re - x->re) * (re - x->re) + (im - x->im) * (im - x->im);
  }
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
