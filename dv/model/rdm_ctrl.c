// decimator model and control-path helpers over DPI
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"
#include "rdm_svbits.h"
// after the model header, whose enums share names with the register header's constants
#include "../../sw/rdm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// matched filter taps, root-raised cosine normalized to unit gain on the symbol peak, s1.15
static double rrc_taps[49];
static double rrc_rolloff = -1.0;
static double rrc_sps = -1.0;

int rdm_ctrl_rrc_coef(double rolloff, double sps, int k) {
  if (rolloff != rrc_rolloff || sps != rrc_sps) {
    double energy = 0.0;
    for (int i = 0; i < 49; i++) {
      rrc_taps[i] = rdm_rrc((i - 24) / sps, rolloff);
      energy += rrc_taps[i] * rrc_taps[i];
    }
    for (int i = 0; i < 49; i++) rrc_taps[i] /= energy;
    rrc_rolloff = rolloff;
    rrc_sps = sps;
  }
  double q = floor(rrc_taps[k] * 32768.0 + 0.5);
  if (q > RDM_MFILT_COEF_MAX(k) || q < RDM_MFILT_COEF_MIN(k)) {
    fprintf(stderr, "rdm_ctrl_rrc_coef: tap %d is %.0f, outside its %u bits\n", k, q,
            RDM_MFILT_COEF_WIDTH(k));
    exit(2);
  }
  return (int)q & 0xFFFF;
}

// peak of transmitted symbol k and the symbol period, in converter samples
double rdm_ctrl_symbol_time(long long k) { return rdm_chan_symbol_time(k); }

double rdm_ctrl_symbol_period(void) { return rdm_chan_symbol_period(); }

// transmitted frame and field at a channel sample index
static int64_t symbol_at(double t) {
  return (int64_t)floor((t - rdm_chan_symbol_time(0)) / rdm_chan_symbol_period());
}

// frame number, field and position in the frame of the symbol peaking at sample t
int rdm_ctrl_symbol_info(double t, long long *frame, int *pos, int *field) {
  int64_t k = symbol_at(t);
  *frame = -1;
  *pos = -1;
  *field = RDM_FLD_NONE;
  if (k < 0) return 0;
  for (int64_t n = rdm_chan_tx_frames() - 1; n >= 0; n--) {
    const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
    if (!f) return 0;
    if (k < f->first_symbol) continue;
    if (k - f->first_symbol >= f->length) return 0;
    *frame = n;
    *pos = (int)(k - f->first_symbol);
    *field = f->field[*pos];
    return 1;
  }
  return 0;
}

// decimator, five halfband stages with a gearbox, one call per clock
#define DEC_STAGES 5
#define DEC_HIST 19
#define DEC_EVENTS 4096

static const int dec_g[5] = {20246, -5299, 1907, -580, 110};

typedef struct {
  int re;
  int im;
} dec_smp_t;

typedef struct {
  int64_t due;
  int sat;
} dec_event_t;

typedef struct {
  int64_t due;
  dec_smp_t smp[16];
} dec_vec_t;

static struct {
  int64_t cycle;
  int stages_prev;
  int k;
  dec_smp_t hist[DEC_STAGES][DEC_HIST];
  int64_t count[DEC_STAGES];
  dec_event_t events[DEC_EVENTS];
  int n_events;
  dec_vec_t vecs[64];
  int n_vecs;
  dec_smp_t gear[16];
  int gear_fill;
  int64_t total_sat;
  int64_t vectors_in;
  int64_t vectors_out;
} dec;

static int sat12(int64_t v, int *sat) {
  if (v > 2047) {
    *sat = 1;
    return 2047;
  }
  if (v < -2048) {
    *sat = 1;
    return -2048;
  }
  return (int)v;
}

static int64_t floor_div(int64_t a, int shift) { return a >> shift; }

static void dec_flush(void) {
  memset(dec.hist, 0, sizeof(dec.hist));
  memset(dec.count, 0, sizeof(dec.count));
  dec.gear_fill = 0;
  // outputs due after this cycle are discarded
  int n = 0;
  for (int i = 0; i < dec.n_events; i++)
    if (dec.events[i].due <= dec.cycle) dec.events[n++] = dec.events[i];
  dec.n_events = n;
  n = 0;
  for (int i = 0; i < dec.n_vecs; i++)
    if (dec.vecs[i].due <= dec.cycle) dec.vecs[n++] = dec.vecs[i];
  dec.n_vecs = n;
}

static void dec_gearbox(dec_smp_t x, int64_t t, int lanes) {
  dec.gear[dec.gear_fill++] = x;
  if (dec.gear_fill == lanes) {
    if (dec.n_vecs == 64) {
      fprintf(stderr, "rdm_ctrl_decim: output queue overflow\n");
      exit(2);
    }
    dec_vec_t *v = &dec.vecs[dec.n_vecs++];
    v->due = t + 1;
    memcpy(v->smp, dec.gear, sizeof(dec_smp_t) * lanes);
    dec.gear_fill = 0;
  }
}

// sample x enters stage n in cycle t
static void dec_push(int n, dec_smp_t x, int64_t t, int lanes) {
  if (n == dec.k) {
    dec_gearbox(x, t, lanes);
    return;
  }
  dec_smp_t *h = dec.hist[n];
  memmove(&h[0], &h[1], sizeof(dec_smp_t) * (DEC_HIST - 1));
  h[DEC_HIST - 1] = x;
  int64_t i = dec.count[n]++;
  if ((i & 1) == 0) return;
  // h[18] is x[2m+1], so x[2m+1-d] is h[18-d]; the centre x[2m-8] is h[9]
  int sat = 0;
  int64_t sr = (int64_t)32768 * h[9].re, si = (int64_t)32768 * h[9].im;
  for (int j = 1; j <= 5; j++) {
    sr += (int64_t)dec_g[j - 1] * (h[9 + 2 * j - 1].re + h[9 - 2 * j + 1].re);
    si += (int64_t)dec_g[j - 1] * (h[9 + 2 * j - 1].im + h[9 - 2 * j + 1].im);
  }
  dec_smp_t y;
  int sat_re = 0, sat_im = 0;
  y.re = sat12(floor_div(sr + 32768, 16), &sat_re);
  y.im = sat12(floor_div(si + 32768, 16), &sat_im);
  sat = sat_re | sat_im;
  int64_t due = t + 6;
  if (sat) {
    if (dec.n_events == DEC_EVENTS) {
      fprintf(stderr, "rdm_ctrl_decim: event queue overflow\n");
      exit(2);
    }
    dec.events[dec.n_events].due = due;
    dec.events[dec.n_events].sat = 1;
    dec.n_events++;
  }
  dec_push(n + 1, y, due, lanes);
}

// one clock: the inputs presented in this cycle, the outputs presented in it returned
int rdm_ctrl_decim(int lanes, int rst_n, int stages, int flush, int valid,
                   const svBitVecVal *vec, svBitVecVal *out_vec, int *out_sat) {
  int out_valid = 0;
  int sat_now = 0;
  int64_t c = dec.cycle;

  // outputs of this cycle, saturations presented in the cycle before
  for (int i = 0; i < dec.n_vecs; i++) {
    if (dec.vecs[i].due == c) {
      out_valid = 1;
      int y[16][2];
      for (int w = 0; w < 384 / 32; w++) out_vec[w] = 0;
      for (int l = 0; l < lanes; l++) {
        y[l][0] = dec.vecs[i].smp[l].re;
        y[l][1] = dec.vecs[i].smp[l].im;
      }
      put_vec(out_vec, lanes, y);
      memmove(&dec.vecs[i], &dec.vecs[i + 1], sizeof(dec_vec_t) * (dec.n_vecs - i - 1));
      dec.n_vecs--;
      break;
    }
  }
  {
    int n = 0;
    for (int i = 0; i < dec.n_events; i++) {
      if (dec.events[i].due == c - 1) sat_now += dec.events[i].sat;
      else if (dec.events[i].due >= c) dec.events[n++] = dec.events[i];
    }
    dec.n_events = n;
  }
  *out_sat = sat_now;
  dec.total_sat += sat_now;
  if (out_valid) dec.vectors_out++;

  // flush on request, on a change of k and in every reset cycle, which also drops the
  // saturations presented in it
  int s = stages > 5 ? 5 : stages;
  if (!rst_n || flush || stages != dec.stages_prev) {
    dec_flush();
    valid = 0;
  }
  if (!rst_n) {
    int n = 0;
    for (int i = 0; i < dec.n_events; i++)
      if (dec.events[i].due != c) dec.events[n++] = dec.events[i];
    dec.n_events = n;
  }
  dec.stages_prev = stages;
  dec.k = s;

  if (valid) {
    dec.vectors_in++;
    int u[16][2];
    get_vec(vec, lanes, u);
    for (int l = 0; l < lanes; l++) {
      dec_smp_t x;
      x.re = u[l][0];
      x.im = u[l][1];
      if (dec.k == 0) dec_gearbox(x, c, lanes);
      else dec_push(0, x, c, lanes);
    }
  }
  dec.cycle++;
  return out_valid;
}

long long rdm_ctrl_decim_get(const char *key) {
  if (!strcmp(key, "sat")) return dec.total_sat;
  if (!strcmp(key, "in")) return dec.vectors_in;
  if (!strcmp(key, "out")) return dec.vectors_out;
  if (!strcmp(key, "k")) return dec.k;
  fprintf(stderr, "rdm_ctrl_decim_get: unknown key %s\n", key);
  exit(2);
}

// loop bandwidth from the averaged response to timing steps of the channel: each step
// moves the signal by delta symbol periods, the response of the loop is 1 - e/delta with e
// the timing error relative to its level before the step, and B_L*T is half the energy of
// the differenced response (blocks of symbols, noise floor from the tail subtracted)
#define BW_MAX 65536

static struct {
  int len;
  int pre;
  double *sum;
  int64_t *count;
  double pre_ring[4096];
  int pre_fill;
  int pre_pos;
  double base;
  double delta;
  int offset;
  int active;
  int steps;
} bw;

void rdm_ctrl_bw_reset(int len) {
  if (len > BW_MAX) len = BW_MAX;
  free(bw.sum);
  free(bw.count);
  memset(&bw, 0, sizeof(bw));
  bw.len = len;
  bw.sum = (double *)calloc(len, sizeof(double));
  bw.count = (int64_t *)calloc(len, sizeof(int64_t));
}

static double bw_error(double t) {
  double x = (t - rdm_chan_symbol_time(0)) / rdm_chan_symbol_period();
  return x - floor(x + 0.5);
}

// mean of the recent errors taken on the circle
static double bw_pre_mean(void) {
  double c = 0.0, s = 0.0;
  for (int i = 0; i < bw.pre_fill; i++) {
    c += cos(2 * M_PI * bw.pre_ring[i]);
    s += sin(2 * M_PI * bw.pre_ring[i]);
  }
  return atan2(s, c) / (2 * M_PI);
}

void rdm_ctrl_bw_step(double delta) {
  if (bw.active) bw.steps++;
  bw.base = bw_pre_mean();
  bw.delta = delta;
  bw.offset = 0;
  bw.active = 1;
  bw.pre_fill = 0;
  bw.pre_pos = 0;
}

// t is the instant in channel samples; skip marks instants whose filter spans the step
void rdm_ctrl_bw_instant(double t, int skip) {
  double e = bw_error(t);
  bw.pre_ring[bw.pre_pos] = e;
  bw.pre_pos = (bw.pre_pos + 1) % 4096;
  if (bw.pre_fill < 4096) bw.pre_fill++;
  if (!bw.active || bw.offset >= bw.len) return;
  double d = e - bw.base;
  d -= floor(d + 0.5);
  if (!skip) {
    bw.sum[bw.offset] += 1.0 - d / bw.delta;
    bw.count[bw.offset]++;
  }
  bw.offset++;
}

double rdm_ctrl_bw_result(int blk, int which) {
  int blocks = bw.len / blk;
  int signal = blocks * 6 / 10;
  double prev = 0.0, h2 = 0.0, tail = 0.0;
  for (int b = 0; b < blocks; b++) {
    double m = 0.0;
    int64_t n = 0;
    for (int i = b * blk; i < (b + 1) * blk; i++) {
      if (bw.count[i]) {
        m += bw.sum[i] / bw.count[i];
        n++;
      }
    }
    if (!n) continue;
    m /= n;
    double h = m - prev;
    if (b < signal) h2 += h * h;
    else tail += h * h;
    prev = m;
  }
  tail = tail * signal / (blocks - signal);
  if (which == 1) return tail / (2.0 * blk);
  if (which == 2) return bw.steps + (bw.active ? 1 : 0);
  if (which == 3) {
    // response at the end of the signal part, which should have settled at one
    double m = 0.0;
    int64_t n = 0;
    for (int i = (signal - 1) * blk; i < signal * blk; i++)
      if (bw.count[i]) {
        m += bw.sum[i] / bw.count[i];
        n++;
      }
    return n ? m / n : -1.0;
  }
  return (h2 - tail) / (2.0 * blk);
}

#ifdef __cplusplus
}
#endif
