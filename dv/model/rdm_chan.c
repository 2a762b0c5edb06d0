#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"

#define PULSE_HALF 24
#define PULSE_RES 4096
#define SYM_RING 256

static rdm_chan_cfg_t chan;
static rdm_frame_cfg_t frame_cfg;
static rdm_rng_t data_rng;
static rdm_rng_t noise_rng;
static double *pulse;
static double period;
static double noise_sigma;
static double allpass_delay;
static int64_t sample_index;
static int64_t saturations;
static double fade_gain = 1.0;
static double level_set_gain = 1.0;

// input level steps, each a gain on signal and noise from its converter sample on
#define LEVEL_STEPS 8
static int64_t level_sample[LEVEL_STEPS];
static double level_gain[LEVEL_STEPS];
static int level_steps;
static int level_next;
static double level_now = 1.0;

// carrier phase step at one symbol of a later frame
static int64_t step_frame = -1;
static int step_position;
static double step_radians;
static double step_time = -1.0;
static double step_total;

static void resolve_step(void);

// symbol stream
static rdm_tx_frame_t *tx_frames;
static int64_t tx_count;
static int64_t next_symbol;
static int64_t frame_symbol;
static rdm_cpx_t ring[SYM_RING];
static rdm_cpx_t allpass_x;
static rdm_cpx_t allpass_y;
static rdm_cpx_t noise_acc[SYM_RING];
static double pulse_energy[SYM_RING];
static int64_t decided_symbol;
static int64_t chan_symbol_errors;

double rdm_rrc(double u, double a) {
  double eps = 1e-9;
  if (fabs(u) < eps) return 1.0 - a + 4.0 * a / M_PI;
  if (a > 0 && fabs(fabs(u) - 1.0 / (4.0 * a)) < eps)
    return a / M_SQRT2 *
           ((1 + 2 / M_PI) * sin(M_PI / (4 * a)) + (1 - 2 / M_PI) * cos(M_PI / (4 * a)));
  double num = sin(M_PI * u * (1 - a)) + 4 * a * u * cos(M_PI * u * (1 + a));
  double den = M_PI * u * (1 - 16 * a * a * u * u);
  return num / den;
}

void rdm_chan_defaults(rdm_chan_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->sps = 2.4;
  cfg->rolloff = 0.2;
  cfg->delay = 40.0;
  cfg->esn0_db = 100.0;
  cfg->level = 512.0;
  cfg->echo_delay = 1.0;
  cfg->seed = 1;
}

static void start_frame(void) {
  rdm_tx_frame_t *f = &tx_frames[tx_count % RDM_TX_FRAMES];
  rdm_frame_build(&frame_cfg, &data_rng, f);
  f->number = tx_count;
  f->first_symbol = next_symbol;
  memset(f->chan_err, 0, sizeof(f->chan_err));
  tx_count++;
  frame_symbol = 0;
}

static void push_symbol(void) {
  const rdm_tx_frame_t *f = &tx_frames[(tx_count - 1) % RDM_TX_FRAMES];
  if (frame_symbol >= f->length) {
    start_frame();
    f = &tx_frames[(tx_count - 1) % RDM_TX_FRAMES];
  }
  ring[next_symbol % SYM_RING] = f->sym[frame_symbol];
  frame_symbol++;
  next_symbol++;
}

void rdm_chan_init(const rdm_chan_cfg_t *cfg, const rdm_frame_cfg_t *fcfg) {
  chan = *cfg;
  frame_cfg = *fcfg;
  rdm_rng_seed(&data_rng, fcfg->seed);
  rdm_rng_seed(&noise_rng, cfg->seed ^ 0x5DEECE66Dull);

  // pulse table over +-PULSE_HALF symbols, unit energy per symbol period
  if (!pulse) pulse = (double *)malloc(sizeof(double) * (2 * PULSE_HALF * PULSE_RES + 2));
  for (int i = 0; i <= 2 * PULSE_HALF * PULSE_RES + 1; i++)
    pulse[i] = rdm_rrc((double)i / PULSE_RES - PULSE_HALF, chan.rolloff);

  // a faster transmit clock gives a shorter symbol period in samples
  period = chan.sps / (1.0 + chan.ppm * 1e-6);
  noise_sigma = chan.noise_en ? sqrt(period / pow(10.0, chan.esn0_db / 10.0) / 2.0) : 0.0;
  allpass_delay = chan.allpass != 0.0 ? (1.0 - chan.allpass) / (1.0 + chan.allpass) : 0.0;
  sample_index = 0;
  saturations = 0;
  memset(&allpass_x, 0, sizeof(allpass_x));
  memset(&allpass_y, 0, sizeof(allpass_y));
  memset(noise_acc, 0, sizeof(noise_acc));
  memset(pulse_energy, 0, sizeof(pulse_energy));
  decided_symbol = 0;
  chan_symbol_errors = 0;

  fade_gain = 1.0;
  level_next = 0;
  level_now = 1.0;
  level_set_gain = 1.0;
  step_frame = -1;
  step_time = -1.0;
  step_total = 0.0;
  if (!tx_frames) tx_frames = (rdm_tx_frame_t *)malloc(sizeof(rdm_tx_frame_t) * RDM_TX_FRAMES);
  tx_count = 0;
  next_symbol = 0;
  start_frame();
}

// later frames take the new format from their first symbol on
void rdm_chan_frame_cfg(const rdm_frame_cfg_t *fcfg) {
  uint64_t seed = frame_cfg.seed;
  frame_cfg = *fcfg;
  frame_cfg.seed = seed;
}

static double pulse_at(double u) {
  double x = (u + PULSE_HALF) * PULSE_RES;
  int i = (int)floor(x);
  if (i < 0 || i >= 2 * PULSE_HALF * PULSE_RES) return 0.0;
  double f = x - i;
  return pulse[i] + f * (pulse[i + 1] - pulse[i]);
}

// symbol k peaks at delay + k * period before the group delay of the all-pass
double rdm_chan_symbol_time(int64_t k) { return chan.delay + (double)k * period + allpass_delay; }

double rdm_chan_symbol_period(void) { return period; }

int64_t rdm_chan_saturations(void) { return saturations; }

int64_t rdm_chan_samples(void) { return sample_index; }

int64_t rdm_chan_tx_frames(void) { return tx_count; }

const rdm_tx_frame_t *rdm_chan_tx_frame(int64_t number) {
  if (number < 0 || number >= tx_count || number < tx_count - RDM_TX_FRAMES + 1) return NULL;
  return &tx_frames[number % RDM_TX_FRAMES];
}

static int quantize(double x, double offset) {
  double q = floor(x * chan.level * level_set_gain + offset + 0.5);
  if (q > 2047) {
    saturations++;
    return 2047;
  }
  if (q < -2048) {
    saturations++;
    return -2048;
  }
  return (int)q;
}

static rdm_cpx_t shaped(double center) {
  int64_t k_lo = (int64_t)ceil(center - PULSE_HALF);
  int64_t k_hi = (int64_t)floor(center + PULSE_HALF);
  if (k_lo < 0) k_lo = 0;
  if (k_lo < next_symbol - SYM_RING) k_lo = next_symbol - SYM_RING;
  while (next_symbol <= k_hi) push_symbol();
  rdm_cpx_t x = {0.0, 0.0};
  for (int64_t k = k_lo; k <= k_hi; k++) {
    double g = pulse_at(center - (double)k);
    x.re += g * ring[k % SYM_RING].re;
    x.im += g * ring[k % SYM_RING].im;
  }
  return x;
}

// The noise is projected on the pulse of every symbol, so an ideal receiver with the true
// instant, phase and gain decides each symbol, and a symbol it gets wrong is a channel error.
static void decide_symbol(int64_t k) {
  int slot = (int)(k % SYM_RING);
  rdm_tx_frame_t *f = NULL;
  for (int64_t n = tx_count - 1; n >= 0 && n > tx_count - RDM_TX_FRAMES; n--) {
    rdm_tx_frame_t *g = &tx_frames[n % RDM_TX_FRAMES];
    if (k >= g->first_symbol) {
      if (k - g->first_symbol < g->length) f = g;
      break;
    }
  }
  if (f && pulse_energy[slot] > 0.0) {
    int pos = (int)(k - f->first_symbol);
    rdm_cpx_t s = f->sym[pos];
    rdm_cpx_t y = {s.re + noise_acc[slot].re / pulse_energy[slot],
                   s.im + noise_acc[slot].im / pulse_energy[slot]};
    double own = (y.re - s.re) * (y.re - s.re) + (y.im - s.im) * (y.im - s.im);
    int wrong = 0;
    if (f->field[pos] == RDM_FLD_DATA) {
      for (int label = 0; label < (1 << rdm_mod_bits(f->modulation)); label++) {
        rdm_cpx_t p = rdm_mod_point(f->modulation, label, frame_cfg.ring1, frame_cfg.ring2);
        double d = (y.re - p.re) * (y.re - p.re) + (y.im - p.im) * (y.im - p.im);
        if (d < own - 1e-12) wrong = 1;
      }
    }
    f->chan_err[pos] = (uint8_t)wrong;
    chan_symbol_errors += wrong;
  }
  noise_acc[slot].re = noise_acc[slot].im = 0.0;
  pulse_energy[slot] = 0.0;
}

int64_t rdm_chan_symbol_errors(void) { return chan_symbol_errors; }

static void project_noise(double center, rdm_cpx_t w, double c, double s) {
  int64_t k_lo = (int64_t)ceil(center - PULSE_HALF);
  int64_t k_hi = (int64_t)floor(center + PULSE_HALF);
  while (decided_symbol < k_lo && decided_symbol < next_symbol) decide_symbol(decided_symbol++);
  if (k_lo < decided_symbol) k_lo = decided_symbol;
  for (int64_t k = k_lo; k <= k_hi; k++) {
    double g = pulse_at(center - (double)k) * fade_gain;
    int slot = (int)(k % SYM_RING);
    noise_acc[slot].re += g * (w.re * c + w.im * s);
    noise_acc[slot].im += g * (w.im * c - w.re * s);
    pulse_energy[slot] += g * g;
  }
}

void rdm_chan_next(rdm_cpx_t *clean, int *re, int *im) {
  double t = (double)sample_index;
  double center = (t - chan.delay) / period;

  // shaped symbols, with an optional second path
  rdm_cpx_t x = shaped(center);
  if (chan.echo_gain != 0.0) {
    rdm_cpx_t e = shaped(center - chan.echo_delay);
    double c = chan.echo_gain * cos(chan.echo_phase), s = chan.echo_gain * sin(chan.echo_phase);
    x.re += e.re * c - e.im * s;
    x.im += e.re * s + e.im * c;
  }
  x.re *= fade_gain;
  x.im *= fade_gain;

  // group delay, first-order all-pass
  if (chan.allpass != 0.0) {
    rdm_cpx_t y;
    y.re = chan.allpass * x.re + allpass_x.re - chan.allpass * allpass_y.re;
    y.im = chan.allpass * x.im + allpass_x.im - chan.allpass * allpass_y.im;
    allpass_x = x;
    allpass_y = y;
    x = y;
  }

  // carrier offset, doppler ramp and phase steps
  resolve_step();
  double phi = rdm_chan_carrier_phase(t);
  double c = cos(phi), s = sin(phi);
  rdm_cpx_t r = {x.re * c - x.im * s, x.re * s + x.im * c};
  if (clean) *clean = r;

  // awgn
  rdm_cpx_t w;
  w.re = noise_sigma * rdm_rng_gauss(&noise_rng);
  w.im = noise_sigma * rdm_rng_gauss(&noise_rng);
  r.re += w.re;
  r.im += w.im;

  // noise seen by an ideal receiver, back in the frame of the symbols
  if (noise_sigma > 0.0) project_noise(center, w, c, s);

  // input level ahead of the converter
  while (level_next < level_steps && level_sample[level_next] <= sample_index)
    level_now = level_gain[level_next++];
  r.re *= level_now;
  r.im *= level_now;

  // iq gain and phase imbalance on the q rail, then the converter's dc offset
  double g = pow(10.0, chan.iq_gain_db / 20.0);
  double p = chan.iq_phase_deg * M_PI / 180.0;
  double q = g * (r.im * cos(p) + r.re * sin(p));

  *re = quantize(r.re, chan.dc_re);
  *im = quantize(q, chan.dc_im);
  sample_index++;
}

// the step takes effect at the peak of the chosen symbol
void rdm_chan_phase_step(int64_t frame, int position, double radians) {
  if (step_time >= 0.0) step_total += step_radians;
  step_frame = frame;
  step_position = position;
  step_radians = radians;
  step_time = -1.0;
}

int rdm_chan_phase_step_done(void) {
  return step_frame < 0 && step_time >= 0.0 && (double)sample_index > step_time;
}

void rdm_chan_fade(double gain) { fade_gain = gain; }

// Steps are kept over a restart of the channel, so that a step at sample 0 sets the level of a
// run from its first sample. Each step must come after the one before.
int rdm_chan_level_step(int64_t sample, double db) {
  if (level_steps == LEVEL_STEPS || sample < 0) return -1;
  if (level_steps > 0 && sample <= level_sample[level_steps - 1]) return -1;
  level_sample[level_steps] = sample;
  level_gain[level_steps] = pow(10.0, db / 20.0);
  level_steps++;
  return 0;
}

void rdm_chan_level_clear(void) {
  level_steps = 0;
  level_next = 0;
  level_now = 1.0;
}

double rdm_chan_level_db(void) { return 20.0 * log10(level_now); }
// a step of the whole converter input, signal and noise alike, ahead of its DC offset
void rdm_chan_level_set(double gain) { level_set_gain = gain; }

int64_t rdm_chan_frame_first_symbol(int64_t number) {
  const rdm_tx_frame_t *f = rdm_chan_tx_frame(number);
  return f ? f->first_symbol : -1;
}

// transmitted symbol k and its field, from the frames still held
const rdm_cpx_t *rdm_chan_symbol(int64_t k, int *field) {
  for (int64_t n = tx_count - 1; n >= 0 && n > tx_count - RDM_TX_FRAMES; n--) {
    const rdm_tx_frame_t *f = &tx_frames[n % RDM_TX_FRAMES];
    if (k < f->first_symbol) continue;
    int pos = (int)(k - f->first_symbol);
    if (pos >= f->length) return NULL;
    *field = f->field[pos];
    return &f->sym[pos];
  }
  return NULL;
}

// field and data bits of symbol k, from the frames still held
int rdm_chan_symbol_info(int64_t k, int *field, int *bit0, int *bit1) {
  for (int64_t n = tx_count - 1; n >= 0 && n > tx_count - RDM_TX_FRAMES; n--) {
    const rdm_tx_frame_t *f = &tx_frames[n % RDM_TX_FRAMES];
    if (k < f->first_symbol) continue;
    int pos = (int)(k - f->first_symbol);
    if (pos >= f->length) return 0;
    *field = f->field[pos];
    *bit0 = *bit1 = -1;
    if (f->field[pos] == RDM_FLD_DATA) {
      *bit0 = f->sym[pos].re < 0;
      *bit1 = f->sym[pos].im < 0;
    }
    return 1;
  }
  return 0;
}

// steps are resolved to a sample time once their frame has been built
static void resolve_step(void) {
  if (step_frame >= 0 && step_frame < tx_count) {
    const rdm_tx_frame_t *f = rdm_chan_tx_frame(step_frame);
    if (f) step_time = rdm_chan_symbol_time(f->first_symbol + step_position);
    step_frame = -1;
  }
}

double rdm_chan_carrier_phase(double t) {
  double cycles = chan.cfo * t / period + 0.5 * chan.cfo_rate * (t / period) * (t / period);
  double phase = chan.phase + step_total;
  if (step_time >= 0.0 && t >= step_time) phase += step_radians;
  return 2.0 * M_PI * (cycles - floor(cycles)) + phase;
}

void rdm_chan_set_esn0(double esn0_db, int noise_en) {
  chan.esn0_db = esn0_db;
  chan.noise_en = noise_en;
  noise_sigma = noise_en ? sqrt(period / pow(10.0, esn0_db / 10.0) / 2.0) : 0.0;
}
