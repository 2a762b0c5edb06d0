// equalizer model, one call per clock with the unit's port values of that clock
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "rdm_model.h"

#define HIST 64
#define TAPS 16
#define START_ACC ((int64_t)1 << 30)
#define WORDS 64
#define DLMS_WORDS 21
// words adapted in EQ_AUTO without the switch to DD, after which a window below it restarts
#define CMA_LIMIT 16384
#define LEVEL_SETTLE 1024

enum { MODE_AUTO = 0, MODE_CMA = 1, MODE_DD = 2, MODE_OFF = 3 };

static int64_t sat(int64_t x, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1, lo = -((int64_t)1 << (bits - 1));
  return x > hi ? hi : x < lo ? lo : x;
}

// phasor 2^14 (cos, sin) of a 16-bit phase, rounded to 1/1,024 turn
static void phasor(int phase, int64_t *wr, int64_t *wi) {
  int c = ((phase + 32) & 0xFFFF) >> 6;
  int q = c >> 8, m = c & 255;
  int64_t cs = (int64_t)floor(16384.0 * cos(2.0 * M_PI * m / 1024.0) + 0.5);
  int64_t sn = (int64_t)floor(16384.0 * sin(2.0 * M_PI * m / 1024.0) + 0.5);
  switch (q) {
    case 0: *wr = cs; *wi = sn; break;
    case 1: *wr = -sn; *wi = cs; break;
    case 2: *wr = -cs; *wi = -sn; break;
    default: *wr = sn; *wi = -cs; break;
  }
}

// one word in flight, t is T, the clock in which the word after it arrived
typedef struct {
  int active;
  int64_t t;
  int64_t seq;
  int64_t pts[32][2];  // p[16 n - 8] to p[16 n + 23]
  rdm_eq_tag_t tags[8];
  int beats;
  int64_t y[8][2];
  int y_sat;
  int64_t e[8][2];
  int e_sat;
  int dd;
  int uw_check;
  int64_t uw_at;
} word_t;

static struct {
  int64_t cycle;
  rdm_eq_in_t port[HIST];
  int have_cur;
  int64_t prev_pts[16][2];
  int64_t cur_pts[16][2];
  rdm_eq_tag_t cur_tags[8];
  int cur_beats;
  int64_t acc[TAPS][2];
  int64_t next_acc[TAPS][2];
  int64_t prev_acc[TAPS][2];
  int64_t filtered;
  int since_restart;
  int settle;
  int tap_sat_pipe[2];
  int restart[HIST];
  int set[HIST];
  int miss[HIST];
  int cma_words;
  int flag[HIST];
  int allowed[HIST];
  int dd_state[HIST];
  int uw_fail[HIST];
  word_t words[WORDS];
  int k;
  int64_t c0[2], cm[2], cp[2];
  int stat_dd, stat_adapting, stat_frozen;
  int evt_restart, evt_uw_restart, evt_acc_sat;
  int held, marked;
  int uw_miss;
} eq;

static const rdm_eq_in_t *port_at(int64_t c) {
  static rdm_eq_in_t zero;
  if (c < 0 || c < eq.cycle - (HIST - 2)) return &zero;
  return &eq.port[c % HIST];
}

// a control input as registered in clock c is its port value in clock c - 1
static const rdm_eq_in_t *reg_at(int64_t c) { return port_at(c - 1); }

static void start_taps(int64_t acc[TAPS][2]) {
  memset(acc, 0, sizeof(int64_t) * TAPS * 2);
  acc[8][0] = START_ACC;
}

void rdm_eq_reset(void) {
  memset(&eq, 0, sizeof(eq));
  start_taps(eq.acc);
  start_taps(eq.prev_acc);
  eq.settle = LEVEL_SETTLE;
}

static int64_t tap(int k, int rail) { return eq.acc[k][rail] >> 16; }

static void filter(word_t *w) {
  for (int s = 0; s < 8; s++) {
    int64_t sr = 0, si = 0;
    for (int k = 0; k < TAPS; k++) {
      // p[m + 8 - k] with m = 16 n + 2 s, held from p[16 n - 8] on
      const int64_t *p = w->pts[2 * s + 16 - k];
      int64_t cr = tap(k, 0), ci = tap(k, 1);
      sr += p[0] * cr - p[1] * ci;
      si += p[0] * ci + p[1] * cr;
    }
    int64_t yr = (sr + 8192) >> 14, yi = (si + 8192) >> 14;
    w->y[s][0] = sat(yr, 16);
    w->y[s][1] = sat(yi, 16);
    w->y_sat += (w->y[s][0] != yr) + (w->y[s][1] != yi);
  }
}

static void errors(word_t *w) {
  int64_t t = w->t;
  int dd = eq.dd_state[(t + 16) % HIST];
  int64_t radius = reg_at(t + 10)->cma_radius;
  int64_t wr, wi;
  phasor(port_at(t + 7)->track_phase, &wr, &wi);
  const rdm_eq_in_t *fc = port_at(t + 8);
  const rdm_eq_in_t *rc = port_at(t + 10);
  w->dd = dd;
  for (int s = 0; s < 8; s++) {
    int field = w->tags[s].field;
    int64_t *e = w->e[s];
    int64_t yr = w->y[s][0], yi = w->y[s][1];
    e[0] = e[1] = 0;
    if (field != RDM_FLD_UW && field != RDM_FLD_HDR && field != RDM_FLD_PILOT &&
        field != RDM_FLD_DATA)
      continue;
    int64_t er, ei;
    if (!dd) {
      int64_t q = yr * yr + yi * yi;
      int64_t d = (q >> 12) - (field == RDM_FLD_DATA ? radius : 4096);
      er = (yr * d + 8192) >> 14;
      ei = (yi * d + 8192) >> 14;
    } else {
      int64_t zr = ((yr * wr + yi * wi) + 8192) >> 14;
      int64_t zi = ((yi * wr - yr * wi) + 8192) >> 14;
      int mod = field == RDM_FLD_DATA ? fc->modulation[w->tags[s].bank] : RDM_MOD_QPSK;
      int dr, di;
      int64_t szr = sat(zr, 16), szi = sat(zi, 16);
      w->e_sat += (szr != zr) + (szi != zi);
      rdm_slice(mod, rc->ring1, rc->ring2, 1, (int)szr, (int)szi, &dr, &di);
      int64_t ur = zr - dr, ui = zi - di;
      er = ((ur * wr - ui * wi) + 32768) >> 16;
      ei = ((ui * wr + ur * wi) + 32768) >> 16;
    }
    e[0] = sat(er, 12);
    e[1] = sat(ei, 12);
    w->e_sat += (e[0] != er) + (e[1] != ei);
  }
}

// the write at the end of clock t, with the step size as registered in t
static int update(word_t *w, int64_t t) {
  const rdm_eq_in_t *c = reg_at(t);
  int shift = w->dd ? c->dd_shift : c->cma_shift;
  int sats = 0;
  for (int k = 0; k < TAPS; k++) {
    int64_t g[2] = {0, 0};
    for (int s = 0; s < 8; s++) {
      const int64_t *p = w->pts[2 * s + 16 - k];
      g[0] += w->e[s][0] * p[0] + w->e[s][1] * p[1];
      g[1] += w->e[s][1] * p[0] - w->e[s][0] * p[1];
    }
    for (int r = 0; r < 2; r++) {
      int64_t a = eq.acc[k][r] - ((16 * g[r]) >> shift);
      eq.next_acc[k][r] = sat(a, 32);
      sats += eq.next_acc[k][r] != a;
    }
  }
  return sats;
}

// known unique-word symbol j removed from y, sqrt(2) y conj(s_j), adds only
static void uw_term(const rdm_eq_in_t *fc, int bank, int j, int64_t yr, int64_t yi, int64_t *v) {
  int64_t u = yr + yi, w = yi - yr;
  int64_t vr = (j & 1) ? w : u, vi = (j & 1) ? -u : w;
  if ((fc->uw[bank] >> j) & 1) {
    vr = -vr;
    vi = -vi;
  }
  v[0] += vr;
  v[1] += vi;
}

static int64_t wrap(int64_t x, int bits) {
  uint64_t m = ((uint64_t)1 << bits) - 1;
  uint64_t u = (uint64_t)x & m;
  return (u >> (bits - 1)) ? (int64_t)(u | ~m) : (int64_t)u;
}

// unique-word sums over one output word, 1 for a failed check ending in it and 2 for a pass
static int uw_word(word_t *w, int64_t t_out) {
  const rdm_eq_in_t *fc = reg_at(t_out);
  int result = 0;
  for (int s = 0; s < 8; s++)
    if (w->tags[s].sof) {
      memset(eq.c0, 0, sizeof(eq.c0));
      memset(eq.cm, 0, sizeof(eq.cm));
      memset(eq.cp, 0, sizeof(eq.cp));
      break;
    }
  for (int s = 0; s < 8; s++) {
    const rdm_eq_tag_t *g = &w->tags[s];
    if (g->sof) eq.k = 0;
    int len = fc->uw_len[g->bank];
    if (g->field == RDM_FLD_UW && eq.k < len) {
      int64_t yr = w->y[s][0], yi = w->y[s][1];
      uw_term(fc, g->bank, eq.k, yr, yi, eq.c0);
      if (eq.k >= 1) uw_term(fc, g->bank, eq.k - 1, yr, yi, eq.cm);
      if (eq.k + 1 < len) uw_term(fc, g->bank, eq.k + 1, yr, yi, eq.cp);
      for (int r = 0; r < 2; r++) {
        eq.c0[r] = wrap(eq.c0[r], 24);
        eq.cm[r] = wrap(eq.cm[r], 24);
        eq.cp[r] = wrap(eq.cp[r], 24);
      }
      if (eq.k == len - 1) {
        int64_t m0 = 0, mm = 0, mp = 0;
        for (int r = 0; r < 2; r++) {
          int64_t a = wrap(eq.c0[r] >> 8, 16), b = wrap(eq.cm[r] >> 8, 16),
                  c = wrap(eq.cp[r] >> 8, 16);
          m0 += a * a;
          mm += b * b;
          mp += c * c;
        }
        result = (mm > m0 || mp > m0) ? 1 : 2;
      }
    }
    if (eq.k < 127) eq.k++;
  }
  return result;
}

// returns 1 with an output word in this clock
int rdm_eq_clock(int rst_n, const rdm_eq_in_t *in, rdm_eq_out_t *out) {
  int64_t t = eq.cycle;
  int h = (int)(t % HIST);
  memset(out, 0, sizeof(*out));
  if (!rst_n) {
    rdm_eq_reset();
    // registered inputs clear, and the first 21 words after the reset make no write
    memset(&eq.port[h], 0, sizeof(eq.port[h]));
    eq.cycle = t + 1;
    return 0;
  }
  // frame and timing lock held from a loss until the word after the first word received after it
  eq.port[h] = *in;
  int fall = in->valid && eq.marked;
  eq.port[h].frame_lock = (in->frame_lock || eq.held) && !fall;
  eq.port[h].timing_lock = (in->timing_lock || eq.held) && !fall;
  if (fall) {
    eq.held = 0;
    eq.marked = 0;
  } else {
    if (in->frame_lock && in->timing_lock) eq.held = 1;
    if (in->valid && in->loss_mark) eq.marked = 1;
  }
  const rdm_eq_in_t *r = reg_at(t), *rp = reg_at(t - 1);
  int hp = (int)((t - 1 + HIST) % HIST);

  // restart, dd state and the conditions of this clock
  int level_ok = r->level_steady && eq.settle == LEVEL_SETTLE;
  int stuck = eq.cma_words == CMA_LIMIT && t >= 2 && eq.miss[(t - 2) % HIST];
  int restart = (r->restart && !rp->restart) || (!r->timing_lock && rp->timing_lock) ||
                (!r->frame_lock && rp->frame_lock) || eq.uw_fail[hp] || stuck;
  int from_uw = eq.uw_fail[hp];
  eq.uw_fail[h] = 0;
  eq.restart[h] = restart;
  // the mer inputs are read on the port, frame lock and the threshold as registered
  eq.set[h] = in->mer_done && r->frame_lock &&
              ((uint64_t)in->mer_err << (r->mer_shift & 63)) <= in->mer_sig;
  eq.miss[h] = in->mer_done && r->frame_lock && !eq.set[h];
  // the write condition of the clock, also shown as adapting
  eq.allowed[h] = r->timing_lock && r->frame_lock && !r->dropout_active && !r->freeze &&
                  r->mode != MODE_OFF && level_ok && !restart &&
                  eq.since_restart == DLMS_WORDS;
  eq.dd_state[h] = r->mode == MODE_DD || (r->mode == MODE_AUTO && eq.flag[h]);
  memcpy(eq.next_acc, eq.acc, sizeof(eq.acc));
  int y_sat = 0, e_sat = 0, tap_sat = 0;

  // words of this clock
  int filtered_now = 0;
  for (int i = 0; i < WORDS; i++) {
    word_t *w = &eq.words[i];
    if (!w->active) continue;
    if (w->t + 1 == t) {
      // the filter of word m writes the update of word m - 21 at the end of the clock
      filter(w);
      w->seq = eq.filtered++;
      filtered_now = 1;
      for (int j = 0; j < WORDS; j++) {
        word_t *old = &eq.words[j];
        if (old->active && old->seq == w->seq - DLMS_WORDS && old != w && old->t + 1 < t) {
          if (eq.allowed[h]) tap_sat += update(old, t);
          old->active = 0;
        }
      }
    }
    if (w->t + 8 == t) {
      out->valid = 1;
      for (int s = 0; s < 8; s++) {
        out->syms[s][0] = (int)w->y[s][0];
        out->syms[s][1] = (int)w->y[s][1];
        out->tags[s] = w->tags[s];
      }
      out->beats = w->beats;
      y_sat += w->y_sat;
      w->uw_check = uw_word(w, t);
      w->uw_at = t + 10;
    }
    if (w->uw_check && w->uw_at == t) {
      // in CMA a failure restarts only after a failure on the unique word before
      if (eq.allowed[h]) {
        int missed = w->uw_check == 1;
        int fail = missed && (eq.dd_state[h] || eq.uw_miss);
        if (fail) eq.uw_fail[h] = 1;
        eq.uw_miss = missed && !fail;
      }
      w->uw_check = 0;
    }
    if (w->t + 17 == t) {
      errors(w);
      e_sat += w->e_sat;
    }
  }

  // a new word on the inputs is T of the word before it
  if (in->valid) {
    if (eq.have_cur) {
      word_t *w = NULL;
      for (int i = 0; i < WORDS && !w; i++)
        if (!eq.words[i].active) w = &eq.words[i];
      if (!w) {
        fprintf(stderr, "rdm_eq_clock: more than %d words in flight\n", WORDS);
        return 0;
      }
      memset(w, 0, sizeof(*w));
      w->active = 1;
      w->t = t;
      for (int i = 0; i < 8; i++) memcpy(w->pts[i], eq.prev_pts[8 + i], sizeof(w->pts[0]));
      for (int i = 0; i < 16; i++) memcpy(w->pts[8 + i], eq.cur_pts[i], sizeof(w->pts[0]));
      for (int i = 0; i < 8; i++) {
        w->pts[24 + i][0] = in->pts[i][0];
        w->pts[24 + i][1] = in->pts[i][1];
      }
      memcpy(w->tags, eq.cur_tags, sizeof(w->tags));
      w->beats = eq.cur_beats;
    }
    memcpy(eq.prev_pts, eq.cur_pts, sizeof(eq.prev_pts));
    for (int i = 0; i < 16; i++) {
      eq.cur_pts[i][0] = in->pts[i][0];
      eq.cur_pts[i][1] = in->pts[i][1];
    }
    memcpy(eq.cur_tags, in->tags, sizeof(eq.cur_tags));
    eq.cur_beats = in->beats;
    eq.have_cur = 1;
  }

  // status of the clock before, events of this clock
  out->dd = eq.stat_dd;
  out->adapting = eq.stat_adapting;
  out->frozen = eq.stat_frozen;
  // the selected tap on the port, from the accumulators of the clock before
  out->tap[0] = (int)sat((eq.prev_acc[in->tap_sel & 15][0] + 32768) >> 16, 16);
  out->tap[1] = (int)sat((eq.prev_acc[in->tap_sel & 15][1] + 32768) >> 16, 16);
  eq.stat_dd = eq.dd_state[h];
  eq.stat_adapting = eq.allowed[h];
  eq.stat_frozen = r->freeze;
  out->restart = eq.evt_restart;
  out->uw_restart = eq.evt_uw_restart;
  out->tap_sat = eq.tap_sat_pipe[1];
  out->acc_sat = eq.evt_acc_sat;
  eq.evt_restart = restart;
  eq.evt_uw_restart = from_uw;
  eq.tap_sat_pipe[1] = eq.tap_sat_pipe[0];
  eq.tap_sat_pipe[0] = tap_sat;
  eq.evt_acc_sat = y_sat + e_sat;

  // state for the next clock
  if (restart || r->mode != MODE_AUTO || eq.flag[h]) eq.cma_words = 0;
  else if (filtered_now && eq.allowed[h] && eq.cma_words < CMA_LIMIT) eq.cma_words++;
  if (restart || !level_ok) eq.since_restart = 0;
  else if (filtered_now && eq.since_restart < DLMS_WORDS) eq.since_restart++;
  // words received after the last word marked at an unsteady level
  if (in->valid && in->level_mark) eq.settle = 0;
  else if (in->valid && eq.settle < LEVEL_SETTLE) eq.settle++;
  memcpy(eq.prev_acc, eq.acc, sizeof(eq.acc));
  if (restart || r->mode == MODE_OFF) {
    start_taps(eq.next_acc);
    eq.uw_miss = 0;
  }
  memcpy(eq.acc, eq.next_acc, sizeof(eq.acc));
  int setting = t >= 2 && eq.set[(t - 2 + HIST) % HIST];
  eq.flag[(t + 1) % HIST] = r->mode == MODE_AUTO && !restart && (eq.flag[h] || setting);
  eq.cycle = t + 1;
  return out->valid;
}
