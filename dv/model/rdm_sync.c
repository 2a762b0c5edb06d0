// frame synchronizer model, one call per clock with the unit's port values
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"

#define SYNC_INSTANCES 4
#define OUT_DELAY 100
#define CHECK_DELAY 14
#define HDR_DELAY 48
#define WORD_RING 128
#define Z_RING 1024
#define FLUSH_WORDS 24
#define MAX_FRAMES 64
#define MAX_CHECKS 8
#define MAX_ACTIONS 32
#define CHECKS_IN_FLIGHT 4
// T/2 points after the on-time point that the equalizer's taps read, in the gateway build only
#define EQ_LATER_PTS 8

enum { ST_SEARCH = 0, ST_ACQUIRE = 1, ST_LOCK = 2 };
enum { KIND_SEARCH, KIND_FLY, KIND_MISS, KIND_SLIP };
enum { HDR_PENDING, HDR_ACCEPTED, HDR_DROPPED };

static const int atan_table[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
static const uint16_t golay_rows[12] = {0xa3b, 0xd1d, 0xe8e, 0xb47, 0xda3, 0xed1,
                                        0xf68, 0xbb4, 0x9da, 0x8ed, 0xc76, 0x7ff};

typedef struct {
  int on[8][2];
  int pts[16][2];
  uint32_t freq;
  uint64_t step;
  int flush;
  int v;
  int bank, search_thresh;
  int loss_mark, cut_mark;
  rdm_sync_bank_t cfg;
} word_t;

// a frame as the tag stage places it
typedef struct {
  int64_t start, end, seq;
  int len, bank, id, kind, status, mute, cut_trim, cut_header, slip_next;
  int hdr_known;
  uint32_t codeword;
  int w;
  rdm_sync_bank_t cfg;
} frame_t;

// a predicted frame armed in the check engine
typedef struct {
  int64_t target, start, seq;
  int bank, w, active, done;
  rdm_sync_bank_t cfg;
} check_t;

// a frame loaded in a coherent engine
typedef struct {
  int64_t start, seq, shifted_at;
  int w, uw_len, shift;
  uint64_t uw;
} load_t;

typedef struct {
  load_t pend[2];
  int npend;
  load_t act;
  int has_act;
  int phase, w;
  int64_t c[3][2], e, a[2];
} engine_t;

// header combining of one frame, from its unique word to its decision
typedef struct {
  int64_t seq, start;
  int uw_len, kind, u, r[2];
  int refine, w, gear, live;
  int64_t c0[2];
  int64_t g[24][2];
} header_t;

// window sums of a coherent engine at the end of a window
typedef struct {
  int64_t seq, c[3][2], e, a[2];
} window_t;

// a decision that waits for an input word and then a number of clocks
enum { ACT_CHECK, ACT_HEADER, ACT_SKIP, ACT_REFINE, ACT_FOUND };

typedef struct {
  int type, extra, w_hat, low;
  int64_t due_word, due_clock;
  window_t r;
} action_t;

// the search pick registered with its evaluation word
typedef struct {
  int valid, cut, bank, v;
  int64_t start, c[2];
  rdm_sync_bank_t cfg;
} pick_t;

typedef struct {
  const rdm_sync_in_t *in;
  int64_t clock, words;
  uint32_t sym, out_sym;
  word_t ring[WORD_RING];
  int z[Z_RING][2];
  int prev_on[2];
  int64_t last_flush_word;
  int64_t cut_pos;

  int state, miss, hdr_miss, gain_index, w_hat, decided, last_header, frame_id;

  int fly_on;
  int64_t fly_next, arm_after, chain_at;
  int frame_len;
  pick_t pick;
  action_t actions[MAX_ACTIONS];
  int nactions;
  int cut_block;

  check_t checks[MAX_CHECKS];
  int nchecks;

  frame_t frames[MAX_FRAMES];
  int nframes;
  int64_t seq;
  // flywheel frame decided in this clock, which takes w_hat as it is at the end of the clock
  int64_t fly_seq;

  engine_t chk, hdr;
  header_t heads[4];
  int nheads;

  int cut_pending, cut_taken;
  int slip_drop_pending;

  // loss of lock owed to the next input word, and whether it came with a dropout
  int loss_owed, cut_owed;
  int timing_prev;

  rdm_sync_out_t regs;
} sync_t;

static sync_t models[SYNC_INSTANCES];
static int cos_table[65];

// arithmetic helpers
static int wrap16(int64_t x) { return (int)(int16_t)(uint16_t)(x & 0xffff); }

static int64_t wrap_bits(int64_t x, int bits) {
  uint64_t m = (1ull << bits) - 1;
  uint64_t u = (uint64_t)x & m;
  if (u >> (bits - 1)) u |= ~m;
  return (int64_t)u;
}

static int64_t mag(int64_t a, int64_t b) {
  int64_t x = a < 0 ? -a : a, y = b < 0 ? -b : b;
  return x > y ? x + y / 2 : y + x / 2;
}

static int sat15(int64_t x) { return x > 32767 ? 32767 : x < -32767 ? -32767 : (int)x; }

static int popcount12(int x) { return __builtin_popcount((unsigned)x & 0xfff); }

static void table_init(void) {
  if (cos_table[0] != 0) return;
  for (int i = 0; i <= 64; i++) cos_table[i] = (int)lround(16384.0 * cos(2.0 * M_PI * i / 256.0));
}

static void cos_sin(int phi, int *c, int *s) {
  int a = (phi >> 8) & 0xff, q = a >> 6, i = a & 63;
  switch (q) {
    case 0: *c = cos_table[i]; *s = cos_table[64 - i]; break;
    case 1: *c = -cos_table[64 - i]; *s = cos_table[i]; break;
    case 2: *c = -cos_table[i]; *s = -cos_table[64 - i]; break;
    default: *c = cos_table[64 - i]; *s = -cos_table[i]; break;
  }
}

static void rotate(const int y[2], int phi, int out[2]) {
  int c, s;
  cos_sin(phi, &c, &s);
  out[0] = sat15(((int64_t)y[0] * c + (int64_t)y[1] * s) >> 14);
  out[1] = sat15(((int64_t)y[1] * c - (int64_t)y[0] * s) >> 14);
}

static int cordic(int64_t x, int64_t y) {
  int angle = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    angle = 0x8000;
  }
  x = wrap_bits(x, 21);
  y = wrap_bits(y, 21);
  for (int i = 0; i < 14; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      angle += atan_table[i];
    } else {
      x -= ys;
      y += xs;
      angle -= atan_table[i];
    }
    x = wrap_bits(x, 21);
    y = wrap_bits(y, 21);
  }
  return angle & 0xffff;
}

// common shift of four values that takes the largest magnitude bit to bit 14
static int norm_top(const int64_t v[4]) {
  uint64_t bits = 0;
  for (int i = 0; i < 4; i++) bits |= (uint64_t)(v[i] < 0 ? ~v[i] : v[i]) & 0xffffffffull;
  int top = 0;
  for (int i = 0; i < 32; i++)
    if ((bits >> i) & 1) top = i;
  return top;
}

static int normalize(int64_t v, int top) {
  return wrap16(top > 14 ? v >> (top - 14) : (int64_t)((uint64_t)v << (14 - top)));
}

// angle of b conj(a) after the common shift, rounded to 18-bit rails
static int step_angle(const int64_t a[2], const int64_t b[2]) {
  int64_t v[4] = {a[0], a[1], b[0], b[1]};
  int top = norm_top(v);
  int64_t n[4];
  for (int i = 0; i < 4; i++) n[i] = normalize(v[i], top);
  int64_t xr = n[2] * n[0] + n[3] * n[1];
  int64_t xi = n[3] * n[0] - n[2] * n[1];
  return wrap16(cordic((xr + (1 << 14)) >> 15, (xi + (1 << 14)) >> 15));
}

static int times_b(int x) {
  int r = 0;
  for (int i = 0; i < 12; i++)
    if ((x >> i) & 1) r ^= golay_rows[i];
  return r;
}

static int golay_decode(uint32_t c, int *info) {
  int lo = (int)(c & 0xfff), hi = (int)((c >> 12) & 0xfff);
  int s = hi ^ times_b(lo), e_lo = -1;
  if (popcount12(s) <= 3) e_lo = 0;
  for (int i = 0; i < 12 && e_lo < 0; i++)
    if (popcount12(s ^ golay_rows[i]) <= 2) e_lo = 1 << i;
  if (e_lo < 0) {
    int s2 = times_b(s);
    if (popcount12(s2) <= 3) e_lo = s2;
    for (int i = 0; i < 12 && e_lo < 0; i++)
      if (popcount12(s2 ^ golay_rows[i]) <= 2) e_lo = s2 ^ golay_rows[i];
  }
  if (e_lo < 0) return 0;
  *info = lo ^ e_lo;
  return 1;
}

static int frame_length(const rdm_sync_bank_t *b) {
  int n = b->data_len, p = 32 * (b->pilot_code + 1);
  return b->uw_len + 96 + n + (b->pilot_en ? 32 * ((n - 1) / p) : 0);
}

static int uw_bit(uint64_t uw, int k) { return (int)((uw >> k) & 1); }

// applied derotator frequency of a word in turns per symbol
static int applied(uint32_t freq, uint64_t step) {
  int64_t h = (int64_t)((step >> 16) & 0x3ffff);
  int64_t hi = (int16_t)(freq >> 16), lo = freq & 0xffff;
  uint32_t f = (uint32_t)(hi * h + ((lo * h) >> 16));
  return (int)((f >> 15) & 0xffff);
}

static void event(sync_t *m, int e) { m->regs.evt[e]++; }

static frame_t *frame_by_seq(sync_t *m, int64_t seq) {
  for (int i = 0; i < m->nframes; i++)
    if (m->frames[i].seq == seq) return &m->frames[i];
  return NULL;
}

static check_t *check_by_seq(sync_t *m, int64_t seq) {
  for (int i = 0; i < m->nchecks; i++)
    if (m->checks[i].seq == seq) return &m->checks[i];
  return NULL;
}

static void drop_check(sync_t *m, int64_t seq) {
  for (int i = 0; i < m->nchecks; i++)
    if (m->checks[i].seq == seq) {
      memmove(&m->checks[i], &m->checks[i + 1], (size_t)(m->nchecks - i - 1) * sizeof(check_t));
      m->nchecks--;
      return;
    }
}

// flywheel stop, as on a loss of lock; the check engine drops its frames and their results
static void stop_flywheel(sync_t *m) {
  m->fly_on = 0;
  m->nchecks = 0;
  m->chk.npend = 0;
  m->chk.has_act = 0;
}

// decisions to stderr when RDM_SYNC_TRACE is set, to follow a mismatch
static void note(const sync_t *m, const char *format, ...) {
  static int on = -1;
  if (on < 0) on = getenv("RDM_SYNC_TRACE") != NULL;
  if (!on) return;
  va_list args;
  va_start(args, format);
  fprintf(stderr, "sync clock %lld word %lld: ", (long long)m->clock, (long long)m->words);
  vfprintf(stderr, format, args);
  va_end(args);
}

static void set_state(sync_t *m, int state) {
  note(m, "state %d -> %d\n", m->state, state);
  if (m->state == ST_LOCK && state == ST_SEARCH) event(m, RDM_SYNC_LOCK_LOSS);
  if (m->state != ST_LOCK && state == ST_LOCK) event(m, RDM_SYNC_LOCK_GAIN);
  m->state = state;
  if (state != ST_LOCK) m->hdr_miss = 0;
}

// a decided frame enters the tag queue and the header engine
static frame_t *place(sync_t *m, int64_t start, int bank, const rdm_sync_bank_t *cfg, int kind,
                      int w) {
  if (m->nframes == MAX_FRAMES) {
    memmove(&m->frames[0], &m->frames[1], (MAX_FRAMES - 1) * sizeof(frame_t));
    m->nframes--;
  }
  frame_t *f = &m->frames[m->nframes++];
  memset(f, 0, sizeof(*f));
  f->seq = ++m->seq;
  f->start = start;
  f->len = frame_length(cfg);
  f->end = start + f->len;
  f->bank = bank;
  f->cfg = *cfg;
  f->kind = kind;
  f->w = w;
  f->id = m->decided & 15;
  m->decided++;
  m->frame_id = f->id;
  f->status = kind == KIND_SLIP ? HDR_DROPPED : HDR_PENDING;
  f->mute = kind == KIND_SLIP;

  // the frame before ends where this one starts
  for (int i = 0; i < m->nframes - 1; i++) {
    frame_t *p = &m->frames[i];
    if (p->end > start && p->start < start) p->end = start;
  }

  // header engine
  if (m->hdr.npend < 2) {
    load_t *l = &m->hdr.pend[m->hdr.npend++];
    memset(l, 0, sizeof(*l));
    l->shifted_at = -1;
    l->start = start;
    l->seq = f->seq;
    l->w = w;
    l->uw_len = cfg->uw_len;
    l->uw = cfg->uw;
  }
  return f;
}

static void schedule(sync_t *m, int type, int64_t due_word, int extra, const window_t *r,
                     int w_hat) {
  if (m->nactions == MAX_ACTIONS) return;
  action_t *a = &m->actions[m->nactions++];
  a->type = type;
  a->due_word = due_word;
  a->due_clock = -1;
  a->extra = extra;
  a->w_hat = w_hat;
  a->low = 0;
  a->r = *r;
}

// search correlator over the 8 candidates of word x, evaluated at input word wm = x + 18
static void search_word(sync_t *m, int64_t wm, int state) {
  const rdm_sync_in_t *in = m->in;
  int64_t x = wm - 18;
  if (x < 0) return;
  const word_t *at_taps = &m->ring[(x + 11) % WORD_RING];
  const rdm_sync_bank_t *cfg = &at_taps->cfg;
  int thresh = m->ring[(x + 16) % WORD_RING].search_thresh;
  int len = cfg->uw_len, best = -1;
  int64_t best_p = -1, best_c[2] = {0, 0};
  m->pick.valid = 0;
  if (wm < OUT_DELAY || in->dropout_active || state != ST_SEARCH) return;
  if (wm - m->last_flush_word <= FLUSH_WORDS) return;
  for (int lane = 0; lane < 8; lane++) {
    int64_t n = 8 * x + lane, c[2] = {0, 0}, e = 0;
    if (m->cut_block && wrap16(n - m->cut_pos) < 0) continue;
    for (int k = 1; k < len; k++) {
      const int *z = m->z[(n + k) % Z_RING];
      int a = (1 - 2 * uw_bit(cfg->uw, k)) * (1 - 2 * uw_bit(cfg->uw, k - 1));
      int64_t re = (k & 1) ? z[1] : -z[1], im = (k & 1) ? -z[0] : z[0];
      c[0] += a * re;
      c[1] += a * im;
      e += mag(z[0], z[1]);
    }
    int64_t p = mag(c[0], c[1]);
    int64_t p16 = (p >> 2) & 0xffff, e16 = (e >> 2) & 0xffff;
    if (e16 == 0 || p16 * 65536 < (int64_t)thresh * e16) continue;
    if (p > best_p) {
      best_p = p;
      best = lane;
      best_c[0] = c[0];
      best_c[1] = c[1];
    }
  }
  if (best < 0) return;
  note(m, "search pick start %lld p %lld\n", (long long)(8 * x + best), (long long)best_p);
  m->pick.valid = 1;
  m->pick.cut = in->cut || in->dropout_start;
  m->pick.start = 8 * x + best;
  m->pick.c[0] = best_c[0];
  m->pick.c[1] = best_c[1];
  m->pick.bank = at_taps->bank;
  m->pick.cfg = *cfg;
  m->pick.v = m->ring[(x + 17) % WORD_RING].v;
}

// a registered pick starts a frame in the clock after its word
static void search_decide(sync_t *m, int state) {
  pick_t k = m->pick;
  m->pick.valid = 0;
  if (!k.valid || k.cut || state != ST_SEARCH) return;
  // the angle leaves the cordic at the end of the 8th clock
  int w = (cordic(k.c[0], k.c[1]) + k.v) & 0xffff;
  window_t none;
  memset(&none, 0, sizeof(none));
  schedule(m, ACT_FOUND, 0, 0, &none, w);
  m->actions[m->nactions - 1].due_clock = m->clock + 8;
  set_state(m, ST_ACQUIRE);
  // an acquisition starts a miss count of its own
  m->miss = 0;
  frame_t *f = place(m, k.start, k.bank, &k.cfg, KIND_SEARCH, w);
  m->fly_on = 1;
  m->fly_next = f->start + f->len;
  m->arm_after = m->clock + 3;
  m->chain_at = m->clock + 3;
}

// one word of a coherent engine, with the code-bit sums at the header tap
static int engine_word(sync_t *m, engine_t *g, int64_t wk, int is_header, window_t *out) {
  static const int zero[2] = {0, 0};
  const word_t *wd = &m->ring[((wk % WORD_RING) + WORD_RING) % WORD_RING];
  int64_t p0 = 8 * wk;
  int v = wk >= 0 ? wd->v : 0;

  // activation sees the start before a slip decided in the same clock
  int64_t first = g->npend > 0 ? g->pend[0].start : 0;
  if (g->npend > 0 && g->pend[0].shifted_at == m->clock) first -= g->pend[0].shift;
  if (g->npend > 0 && !g->has_act && wrap16(first - p0) <= 16) {
    g->act = g->pend[0];
    g->pend[0] = g->pend[1];
    g->npend--;
    g->has_act = 1;
    g->w = g->act.w;
    memset(g->c, 0, sizeof(g->c));
    g->e = 0;
    g->a[0] = g->a[1] = 0;
    if (!is_header) {
      check_t *c = check_by_seq(m, g->act.seq);
      if (c) c->active = 1;
    } else if (m->nheads < 4) {
      header_t *h = &m->heads[m->nheads++];
      memset(h, 0, sizeof(*h));
      h->seq = g->act.seq;
      h->start = g->act.start;
      h->uw_len = g->act.uw_len;
    }
  }

  int wn = (g->w - v) & 0xffff;
  for (int s = 0; s < 8; s++) {
    int y[2];
    int64_t x = p0 + s;
    rotate(wk >= 0 ? wd->on[s] : zero, (g->phase + s * wn) & 0xffff, y);
    if (g->has_act) {
      int len = g->act.uw_len;
      for (int e = -1; e <= 1; e++) {
        int64_t kk = x - (g->act.start + e);
        if (kk < 0 || kk >= len) continue;
        int sign = 1 - 2 * uw_bit(g->act.uw, (int)kk);
        int64_t tr = (kk & 1) ? y[1] : y[0], ti = (kk & 1) ? -y[0] : y[1];
        g->c[e + 1][0] += sign * tr;
        g->c[e + 1][1] += sign * ti;
        if (e == 0) {
          g->e += mag(y[0], y[1]);
          if (kk < len / 2) {
            g->a[0] += sign * tr;
            g->a[1] += sign * ti;
          }
        }
      }
    }
    if (is_header) {
      for (int i = 0; i < m->nheads; i++) {
        header_t *h = &m->heads[i];
        int64_t q = x - h->start - h->uw_len;
        if (q < 0 || q >= 96) continue;
        int64_t k = h->uw_len + q;
        h->g[q / 4][0] += (k & 1) ? y[1] : y[0];
        h->g[q / 4][1] += (k & 1) ? -y[0] : y[1];
        if (y[0] || y[1]) h->live = 1;
        if (q == 95) {
          window_t w;
          memset(&w, 0, sizeof(w));
          w.seq = h->seq;
          schedule(m, ACT_HEADER, m->words + 27, 5, &w, 0);
        }
      }
    }
  }
  g->phase = (g->phase + 8 * wn) & 0xffff;

  // A frame whose symbol 8 is in this word takes over the header slicer, and a header still
  // open before it is given up. The skip leaves when that header's result would have, had it
  // ended in this word.
  for (int i = 0; is_header && i < m->nheads; i++) {
    int64_t copy = m->heads[i].start + 8;
    if (copy < p0 || copy > p0 + 7) continue;
    for (int k = 0; k < i; k++) {
      header_t *o = &m->heads[k];
      if (o->start + o->uw_len + 95 <= p0 + 7) continue;
      window_t w;
      memset(&w, 0, sizeof(w));
      w.seq = o->seq;
      schedule(m, ACT_SKIP, m->words + 27, 5, &w, 0);
      note(m, "header of frame at %lld given up\n", (long long)o->start);
      memmove(o, o + 1, (size_t)(m->nheads - k - 1) * sizeof(header_t));
      m->nheads--;
      k--;
      i--;
    }
  }

  // the check ends with the window of offset +1, the header reference with the unique word
  if (!g->has_act || p0 + 7 < g->act.start + g->act.uw_len - is_header) return 0;
  g->has_act = 0;
  out->seq = g->act.seq;
  memcpy(out->c, g->c, sizeof(out->c));
  out->e = g->e;
  out->a[0] = g->a[0];
  out->a[1] = g->a[1];
  return 1;
}

// later predictions and waiting checks follow a slip
static void shift_after(sync_t *m, int64_t seq, int delta) {
  for (int i = 0; i < m->nchecks; i++) {
    check_t *c = &m->checks[i];
    if (c->seq <= seq) continue;
    c->target += delta;
    if (!c->active) c->start += delta;
  }
  for (int i = 0; i < m->chk.npend; i++)
    if (m->chk.pend[i].seq > seq) {
      m->chk.pend[i].start += delta;
      m->chk.pend[i].shift = delta;
      m->chk.pend[i].shifted_at = m->clock;
    }
  m->fly_next += delta;
}

// check outcome of a predicted frame
static void check_outcome(sync_t *m, const window_t *r) {
  check_t *c = check_by_seq(m, r->seq);
  if (!c) return;
  check_t k = *c;
  drop_check(m, r->seq);

  int64_t e16 = (r->e >> 6) & 0xffff;
  int chosen = 2;
  int64_t best = -1;
  int pass[3];
  for (int e = -1; e <= 1; e++) {
    int64_t at = k.start + e;
    int64_t g = mag(r->c[e + 1][0], r->c[e + 1][1]);
    pass[e + 1] = e16 != 0 && ((g >> 6) & 0xffff) * 65536 >= (int64_t)m->in->check_thresh * e16;
    if (at < k.target - 1 || at > k.target + 1) continue;
    if (g > best || (g == best && at == k.target)) {
      best = g;
      chosen = e;
    }
  }
  if (chosen == 2) return;
  int64_t at = k.start + chosen;
  note(m, "check target %lld start %lld chosen %d pass %d%d%d g %lld e %lld\n",
       (long long)k.target, (long long)k.start, chosen, pass[0], pass[1], pass[2], (long long)best,
       (long long)r->e);
  int limit = m->in->miss_limit == 0 ? 1 : m->in->miss_limit;

  if (pass[chosen + 1] && at == k.target) {
    m->miss = 0;
    m->fly_seq = place(m, at, k.bank, &k.cfg, KIND_FLY, m->w_hat)->seq;
  } else if (m->miss + 1 >= limit) {
    // a slip counts as a miss, and neither is placed at the limit
    event(m, pass[chosen + 1] ? RDM_SYNC_SLIP : RDM_SYNC_UW_MISS);
    m->miss = 0;
    set_state(m, ST_SEARCH);
    stop_flywheel(m);
  } else if (pass[chosen + 1]) {
    // timing slip, the frame before is closed as aborted
    event(m, RDM_SYNC_SLIP);
    m->slip_drop_pending++;
    m->miss++;
    for (int i = m->nframes - 1; i >= 0; i--) {
      frame_t *p = &m->frames[i];
      if (p->start < at) {
        p->slip_next = 1;
        break;
      }
    }
    shift_after(m, k.seq, (int)(at - k.target));
    m->fly_seq = place(m, at, k.bank, &k.cfg, KIND_SLIP, m->w_hat)->seq;
  } else {
    event(m, RDM_SYNC_UW_MISS);
    m->miss++;
    m->fly_seq = place(m, k.target, k.bank, &k.cfg, KIND_MISS, m->w_hat)->seq;
  }
}

// reference, residual frequency and refined estimate at the end of a unique word
static void header_reference(sync_t *m, const window_t *r) {
  header_t *h = NULL;
  for (int i = 0; i < m->nheads; i++)
    if (m->heads[i].seq == r->seq) h = &m->heads[i];
  frame_t *f = frame_by_seq(m, r->seq);
  if (!h || !f) return;
  int ref[2] = {wrap16(r->c[1][0] >> 6), wrap16(r->c[1][1] >> 6)};
  int64_t a[2] = {r->a[0], r->a[1]};
  int64_t b[2] = {r->c[1][0] - r->a[0], r->c[1][1] - r->a[1]};
  int angle = step_angle(a, b);
  int len = h->uw_len;
  int64_t recip = ((1 << 17) + len / 2) / len;
  int64_t u = 0;
  h->gear = 0;
  if (f->kind == KIND_SEARCH) {
    u = ((int64_t)angle * recip) >> 8;
    m->gain_index = 1;
  } else if (f->kind == KIND_FLY) {
    u = ((int64_t)angle * recip) >> (8 + m->gain_index);
    h->gear = m->gain_index;
    if (m->gain_index < 5) m->gain_index++;
  }
  // a found frame sets w_hat 14 clocks after the halves are taken, 6 words on
  int refined = (f->w + (int)((u >> 8) + ((u >> 7) & 1))) & 0xffff;
  if (f->kind == KIND_SEARCH) schedule(m, ACT_REFINE, m->words + 6, 14, r, refined);
  h->u = (int)u;
  h->r[0] = ref[0];
  h->r[1] = ref[1];
  h->refine = f->kind == KIND_SEARCH || f->kind == KIND_FLY;
  h->w = f->w;
  h->c0[0] = r->c[1][0];
  h->c0[1] = r->c[1][1];
}

// frames placed after a failed acquisition are dropped
static void drop_after(sync_t *m, int64_t seq) {
  for (int i = 0; i < m->nframes; i++) {
    frame_t *f = &m->frames[i];
    if (f->seq > seq) {
      f->status = HDR_DROPPED;
      f->mute = 1;
    }
  }
}

// code bit j rotated by the residual phase from the unique-word centre
static void header_bit(const header_t *h, int j, int gr[2]) {
  int g[2] = {wrap16(h->g[j][0] >> 2), wrap16(h->g[j][1] >> 2)};
  int64_t d = h->uw_len / 2 + 4 * j + 2;
  int psi = (int)((((int64_t)h->u * d) >> 8) & 0xffff);
  rotate(g, psi, gr);
}

// slice, decode and decide one header
static uint32_t header_slice(const header_t *h) {
  uint32_t code = 0;
  for (int j = 0; j < 24; j++) {
    int gr[2];
    header_bit(h, j, gr);
    if ((int64_t)gr[0] * h->r[0] + (int64_t)gr[1] * h->r[1] < 0) code |= 1u << j;
  }
  return code;
}

// frame frequency over unique word and decoded header, from two halves (L + 96) / 2 apart
static void header_refine(sync_t *m, const header_t *h, uint32_t codeword) {
  int len = h->uw_len, split = (100 - len) >> 3;
  int64_t half[2][2] = {{h->c0[0], h->c0[1]}, {0, 0}}, sum[2][2] = {{0, 0}, {0, 0}};
  for (int j = 0; j < 24; j++) {
    int gr[2], sign = (codeword >> j) & 1 ? -1 : 1, k = j < split ? 0 : 1;
    header_bit(h, j, gr);
    sum[k][0] += sign * gr[0];
    sum[k][1] += sign * gr[1];
  }
  for (int k = 0; k < 2; k++) {
    half[k][0] += 4 * sum[k][0];
    half[k][1] += 4 * sum[k][1];
  }
  int angle = step_angle(half[0], half[1]);
  int64_t rate = (131072 + (len + 96) / 2) / (len + 96);
  int64_t total = h->u + (((int64_t)angle * rate) >> 8);
  int64_t d = wrap_bits(total >> (h->gear + 7), 17);
  int w = (h->w + (int)(d >> 1) + (int)(d & 1)) & 0xffff;
  // w_hat takes it 15 clocks after the decoder result, unless a found frame's value lands then
  window_t none;
  memset(&none, 0, sizeof(none));
  schedule(m, ACT_REFINE, 0, 0, &none, w);
  m->actions[m->nactions - 1].due_clock = m->clock + 15;
  m->actions[m->nactions - 1].low = 1;
  note(m, "header refine of frame at %lld angle %d w_hat %d\n", (long long)h->start, angle, w);
}

static void header_decide(sync_t *m, header_t *h) {
  frame_t *f = frame_by_seq(m, h->seq);
  uint32_t code = header_slice(h);
  int info = 0, ok = golay_decode(code, &info);
  note(m, "header of frame at %lld code %06x decoded %d info %03x\n", (long long)h->start, code, ok,
       info);
  if (ok) m->last_header = info;
  if (ok && h->refine) header_refine(m, h, (uint32_t)info | ((uint32_t)times_b(info) << 12));
  if (!f) return;
  int match = ok && (info & 3) == f->cfg.modulation && ((info >> 2) & 1) == f->cfg.pilot_en &&
              ((info >> 3) & 31) == f->cfg.pilot_code && (info >> 8) == 0 && h->live;
  if (!f->mute) {
    event(m, match ? RDM_SYNC_FRAME_OK : ok ? RDM_SYNC_HDR_MISMATCH : RDM_SYNC_HDR_FAIL);
    f->status = match ? HDR_ACCEPTED : HDR_DROPPED;
  }

  // frames dropped by a slip or an acquisition keep their known header symbols
  if (match && !f->cut_header) {
    f->hdr_known = 1;
    f->codeword = (uint32_t)info | ((uint32_t)times_b(info) << 12);
  }
  // headers of flywheel frames in lock have a miss count of their own
  if (f->kind != KIND_SEARCH && !f->mute && m->state == ST_LOCK) {
    int limit = m->in->miss_limit == 0 ? 1 : m->in->miss_limit;
    if (match) {
      m->hdr_miss = 0;
    } else if (m->hdr_miss + 1 < limit) {
      m->hdr_miss++;
    } else {
      set_state(m, ST_SEARCH);
      stop_flywheel(m);
    }
  }

  // a frame dropped with its chain makes no event, so it decides no acquisition either
  if (f->kind == KIND_SEARCH && !f->mute && m->state == ST_ACQUIRE) {
    if (match) {
      set_state(m, ST_LOCK);
    } else {
      set_state(m, ST_SEARCH);
      stop_flywheel(m);
      drop_after(m, f->seq);
    }
  }
}

// predicted starts enter the check engine one at a time
static void arm(sync_t *m, int state) {
  const rdm_sync_in_t *in = m->in;
  if (!m->fly_on || m->clock < m->arm_after || in->arm_hold || m->chk.npend != 0 ||
      m->nchecks >= CHECKS_IN_FLIGHT || state == ST_SEARCH || m->state == ST_SEARCH)
    return;

  // the next start returns from the length unit 2 clocks after an arm
  m->arm_after = m->clock + 3;
  m->chain_at = m->clock + 3;
  check_t *c = &m->checks[m->nchecks++];
  memset(c, 0, sizeof(*c));
  c->seq = ++m->seq;
  c->target = m->fly_next;
  c->start = m->fly_next;
  c->bank = in->bank & 1;
  c->cfg = in->bank_cfg[c->bank];
  c->w = m->w_hat;
  load_t *l = &m->chk.pend[m->chk.npend++];
  memset(l, 0, sizeof(*l));
  l->shifted_at = -1;
  l->start = c->start;
  l->seq = c->seq;
  l->w = c->w;
  l->uw_len = c->cfg.uw_len;
  l->uw = c->cfg.uw;
  note(m, "arm start %lld w %d\n", (long long)c->start, c->w);
  m->regs.arm = 1;
  m->regs.arm_sym = (uint32_t)(m->sym + (c->start - 8 * m->words));
  m->frame_len = frame_length(&c->cfg);
  m->fly_next = c->target + frame_length(&c->cfg);
}

// dropout start or commit cut
static void cut(sync_t *m) {
  int64_t at = 8 * m->words + 8;
  if (m->state == ST_LOCK) event(m, RDM_SYNC_LOCK_LOSS);
  m->state = ST_SEARCH;
  m->miss = 0;
  m->hdr_miss = 0;
  m->cut_pos = at;
  m->cut_block = 1;

  // undecided frames that the cut drops, also those that end before it
  for (int i = 0; i < m->nchecks; i++)
    if (m->checks[i].target < at) m->cut_pending++;
  if (m->fly_on && m->fly_next < at) m->cut_pending++;
  stop_flywheel(m);

  // decided frames
  int keep = 0;
  for (int i = 0; i < m->nframes; i++) {
    frame_t *f = &m->frames[i];
    if (f->start >= at) continue;
    if (f->end > at) {
      f->end = at;
      f->cut_trim = 1;
      m->cut_taken++;
    }
    if (f->start + f->cfg.uw_len + 96 > at) {
      f->status = HDR_DROPPED;
      f->mute = 1;
      f->cut_header = 1;
      f->hdr_known = 0;
    }
    m->frames[keep++] = *f;
  }
  m->nframes = keep;

  // the header engine forgets frames that the cut removed
  for (int i = 0; i < m->hdr.npend; i++)
    if (!frame_by_seq(m, m->hdr.pend[i].seq)) {
      m->hdr.pend[i] = m->hdr.pend[i + 1];
      m->hdr.npend--;
      i--;
    }
}

// tags of one output word
static void tag_word(sync_t *m, int64_t wk, rdm_sync_out_t *o) {
  int reach = m->in->word_pts == 16 ? EQ_LATER_PTS / 2 : 0;
  unsigned ahead = (unsigned)m->ring[wk % WORD_RING].flush |
                   (unsigned)m->ring[(wk + 1) % WORD_RING].flush << 8;
  o->beats = 0;
  for (int s = 0; s < 8; s++) {
    int64_t x = 8 * wk + s;
    rdm_eq_tag_t *t = &o->tags[s];
    memset(t, 0, sizeof(*t));
    while (m->nframes > 0 && m->frames[0].end <= x) {
      memmove(&m->frames[0], &m->frames[1], (size_t)(m->nframes - 1) * sizeof(frame_t));
      m->nframes--;
    }
    frame_t *f = NULL;
    for (int i = 0; i < m->nframes; i++)
      if (m->frames[i].start <= x && x < m->frames[i].end) {
        f = &m->frames[i];
        break;
      }
    if (!f) continue;
    int64_t q = x - f->start;
    int len = f->cfg.uw_len;
    t->frame_id = f->id;
    t->bank = f->bank;
    t->sof = q == 0;
    t->eof = x == f->end - 1;
    if (q < len) {
      t->field = RDM_FLD_UW;
    } else if (q < len + 96) {
      t->field = RDM_FLD_HDR;
      if (f->hdr_known) {
        t->hdr_known = 1;
        t->hdr_bit = (int)((f->codeword >> ((q - len) / 4)) & 1);
      }
    } else {
      int64_t dq = q - len - 96;
      int p = 32 * (f->cfg.pilot_code + 1);
      int data = f->status == HDR_ACCEPTED;
      // a pilot block that does not end before the frame's last symbol (cut or slip) leaves
      // the frame, which then ends at the data symbol before the block
      int64_t block_end = f->start + len + 96 + (dq / (p + 32)) * (p + 32) + p + 31;
      int unfinished = f->cfg.pilot_en && block_end >= f->end - 1;
      t->field = data ? RDM_FLD_DATA : RDM_FLD_DROP;
      if (f->cfg.pilot_en && dq % (p + 32) >= p) {
        if (unfinished) {
          memset(t, 0, sizeof(*t));
          continue;
        }
        t->field = RDM_FLD_PILOT;
      }
      if (unfinished && dq % (p + 32) == p - 1) t->eof = 1;
      if (dq == 0 && data) {
        int n = f->cfg.data_len, blocks = f->cfg.pilot_en ? (n - 1) / p : 0;
        int total = n + 32 * blocks;
        o->beats = (s + total - 1) / 8 + 1 - blocks * (s == 0 ? 4 : 3);
      }
    }
    if (t->eof && f->cut_trim) {
      t->aborted = 1;
    } else if (t->eof && f->slip_next && f->status == HDR_ACCEPTED) {
      t->aborted = 1;
      m->slip_drop_pending++;
    }
    // a frame that ends on a flush symbol, or whose last symbol the equalizer filters with one,
    // was not received whole
    if (t->eof && ((ahead >> s) & ((2u << reach) - 1))) t->aborted = 1;
    if (t->eof) {
      int k = 0;
      while (s + k < 16 && !((ahead >> (s + k)) & 1)) k++;
      if (s + k < 16) note(m, "eof at %lld, flush symbol %d later, aborted %d\n", (long long)x, k,
                           t->aborted);
    }
  }
}

static header_t *take_header(sync_t *m, int64_t seq, header_t *out) {
  for (int i = 0; i < m->nheads; i++)
    if (m->heads[i].seq == seq) {
      *out = m->heads[i];
      memmove(&m->heads[i], &m->heads[i + 1], (size_t)(m->nheads - i - 1) * sizeof(header_t));
      m->nheads--;
      return out;
    }
  return NULL;
}

// decisions whose clock has come, in the order they were scheduled
// Headers go ahead of a check of the same clock, because a header can stop the flywheel and
// the check result is then discarded.
static void run_actions(sync_t *m, int at_end) {
  for (int pass = 1; pass >= 0; pass--) {
  for (int i = 0; i < m->nactions; i++) {
    action_t a = m->actions[i];
    int late = a.type == ACT_REFINE || a.type == ACT_FOUND;
    if (a.due_clock < 0 || a.due_clock > m->clock || late != at_end) continue;
    if (at_end && a.low != pass) continue;
    if (!at_end && (a.type == ACT_HEADER || a.type == ACT_SKIP) != pass) continue;
    memmove(&m->actions[i], &m->actions[i + 1], (size_t)(m->nactions - i - 1) * sizeof(action_t));
    m->nactions--;
    i--;
    header_t h;
    if (a.type == ACT_CHECK) {
      check_outcome(m, &a.r);
    } else if (a.type == ACT_HEADER) {
      if (take_header(m, a.r.seq, &h)) header_decide(m, &h);
    } else if (a.type == ACT_SKIP) {
      // a given-up header drops its frame and decides nothing else
      frame_t *f = frame_by_seq(m, a.r.seq);
      if (f) {
        f->status = HDR_DROPPED;
        f->mute = 1;
      }
    } else {
      m->w_hat = a.w_hat;
      note(m, "w_hat %d\n", a.w_hat);
      // the frames armed since the search take its estimate
      if (a.type == ACT_FOUND) {
        for (int k = 0; k < m->chk.npend; k++) m->chk.pend[k].w = a.w_hat;
        for (int k = 0; k < m->nchecks; k++) m->checks[k].w = a.w_hat;
        m->chk.w = a.w_hat;
      }
    }
  }
  }
}

void rdm_sync_clock(int inst, const rdm_sync_in_t *in, rdm_sync_out_t *out) {
  sync_t *m = &models[inst & (SYNC_INSTANCES - 1)];
  table_init();
  m->in = in;
  if (!in->rst_n) {
    memset(m, 0, sizeof(*m));
    m->last_flush_word = -1000;
    m->gain_index = 5;
    *out = m->regs;
    return;
  }
  m->clock++;
  int state = m->state;

  // event pulses and the arm strobe last one clock
  memset(m->regs.evt, 0, sizeof(m->regs.evt));
  m->regs.arm = 0;

  // cut, then the decisions of this clock, then arming
  int cut_now = in->dropout_start || in->cut;
  if (cut_now) {
    cut(m);
    m->pick.valid = 0;
  }
  if (m->cut_block && wrap16(8 * m->words - m->cut_pos) > 512) m->cut_block = 0;
  search_decide(m, state);
  run_actions(m, 0);
  if (!cut_now) arm(m, state);

  if (in->valid) {
    int64_t wm = m->words;
    word_t *wd = &m->ring[wm % WORD_RING];
    int nonflush = 0;
    memcpy(wd->pts, in->pts, sizeof(wd->pts));
    for (int s = 0; s < 8; s++) {
      const int *p = in->pts[s * in->word_pts / 8];
      wd->on[s][0] = p[0];
      wd->on[s][1] = p[1];
      if (!((in->flush >> s) & 1)) nonflush++;
    }
    wd->freq = in->freq;
    wd->step = in->step;
    wd->flush = in->flush;
    wd->v = applied(in->freq, in->step);
    wd->bank = in->bank & 1;
    wd->cfg = in->bank_cfg[wd->bank];
    wd->search_thresh = in->search_thresh;
    wd->loss_mark = m->loss_owed;
    wd->cut_mark = m->cut_owed;
    m->loss_owed = 0;
    m->cut_owed = 0;

    // decisions that wait for this word; a header's codeword is registered in its clock
    m->regs.hdr_valid = 0;
    for (int i = 0; i < m->nactions; i++) {
      action_t *a = &m->actions[i];
      if (a->due_clock != -1 || a->due_word > wm) continue;
      a->due_clock = m->clock + a->extra;
      for (int k = 0; k < m->nheads && a->type == ACT_HEADER; k++)
        if (m->heads[k].seq == a->r.seq) {
          m->regs.hdr_valid = 1;
          m->regs.hdr_code = header_slice(&m->heads[k]);
        }
    }

    // differential products and the search
    for (int s = 0; s < 8; s++) {
      int64_t y0 = wd->on[s][0], y1 = wd->on[s][1];
      int64_t re = (y0 * m->prev_on[0] + y1 * m->prev_on[1]) >> 16;
      int64_t im = (y1 * m->prev_on[0] - y0 * m->prev_on[1]) >> 16;
      int *z = m->z[(8 * wm + s) % Z_RING];
      z[0] = re > 2047 ? 2047 : re < -2048 ? -2048 : (int)re;
      z[1] = im > 2047 ? 2047 : im < -2048 ? -2048 : (int)im;
      m->prev_on[0] = (int)y0;
      m->prev_on[1] = (int)y1;
    }
    search_word(m, wm, state);
    if (in->flush) m->last_flush_word = wm;

    // check tap, its outcome 11 words and one clock on
    window_t r;
    if (engine_word(m, &m->chk, wm - CHECK_DELAY, 0, &r)) schedule(m, ACT_CHECK, wm + 11, 1, &r, 0);

    // header tap
    if (engine_word(m, &m->hdr, wm - HDR_DELAY, 1, &r)) header_reference(m, &r);

    // output word
    if (wm >= OUT_DELAY) {
      int64_t wk = wm - OUT_DELAY;
      const word_t *ow = &m->ring[wk % WORD_RING];
      m->regs.valid = 1;
      memcpy(m->regs.pts, ow->pts, sizeof(m->regs.pts));
      m->regs.freq = ow->freq;
      m->regs.step = ow->step;
      m->regs.flush = ow->flush;
      m->regs.out_sym = m->out_sym;
      tag_word(m, wk, &m->regs);
      m->regs.loss_mark = ow->loss_mark;
      m->regs.cut_mark = ow->cut_mark;
      for (int s = 0; s < 8; s++)
        if (!((ow->flush >> s) & 1)) m->out_sym++;
    } else {
      m->regs.valid = 0;
      m->regs.loss_mark = 0;
      m->regs.cut_mark = 0;
    }
    m->words++;
    m->sym += (uint32_t)nonflush;
  } else {
    m->regs.valid = 0;
    m->regs.flush = 0;
    m->regs.hdr_valid = 0;
    m->regs.loss_mark = 0;
    m->regs.cut_mark = 0;
  }
  run_actions(m, 1);
  if (m->fly_seq != 0) {
    frame_t *f = frame_by_seq(m, m->fly_seq);
    if (f) f->w = m->w_hat;
    for (int i = 0; i < m->hdr.npend; i++)
      if (m->hdr.pend[i].seq == m->fly_seq) m->hdr.pend[i].w = m->w_hat;
    m->fly_seq = 0;
  }

  // pulses that wait their turn; a trimmed record is counted in the clock after the cut
  if (m->cut_pending > 0) {
    event(m, RDM_SYNC_CUT);
    m->cut_pending--;
  }
  m->cut_pending += m->cut_taken;
  m->cut_taken = 0;
  if (m->slip_drop_pending > 0) {
    event(m, RDM_SYNC_SLIP_DROP);
    m->slip_drop_pending--;
  }

  // every loss of frame lock, and a fall of timing lock in frame lock, is owed to the next word
  int lock_lost = m->regs.evt[RDM_SYNC_LOCK_LOSS] != 0;
  if (lock_lost || (m->timing_prev && !in->timing_lock && state == ST_LOCK)) {
    m->loss_owed = 1;
    if (lock_lost && in->dropout_start) m->cut_owed = 1;
  }
  m->timing_prev = in->timing_lock;

  m->regs.state = m->state;
  m->regs.lock = m->state == ST_LOCK;
  m->regs.last_header = m->last_header;
  m->regs.frame_id = m->frame_id;
  // the chain's next start and the frame length return 2 clocks after a decision or an arm
  m->regs.next_valid = m->fly_on && m->clock + 1 >= m->chain_at;
  if (m->clock + 1 >= m->chain_at) m->regs.frame_len = m->frame_len;
  m->regs.w_hat = m->w_hat;
  m->regs.next_sym = (uint32_t)(m->sym + (m->fly_next - 8 * m->words));
  *out = m->regs;
}

long long rdm_sync_get(int inst, const char *key) {
  sync_t *m = &models[inst & (SYNC_INSTANCES - 1)];
  if (!strcmp(key, "w_hat")) return m->w_hat;
  if (!strcmp(key, "state")) return m->state;
  if (!strcmp(key, "miss")) return m->miss;
  if (!strcmp(key, "hdr_miss")) return m->hdr_miss;
  if (!strcmp(key, "gain_index")) return m->gain_index;
  if (!strcmp(key, "words")) return m->words;
  fprintf(stderr, "rdm_sync_get: unknown key %s\n", key);
  exit(2);
}
