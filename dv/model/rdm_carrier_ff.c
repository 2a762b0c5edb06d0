// carrier feedforward section model, one call per clock with the unit's port values
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"

#define FF_DELAY_WORDS 160
#define FF_OUT_LAT 27
#define FF_READ_LAT 4
#define FF_REF_LAT 28
#define FF_TABLE 32
#define FF_HIST 64
#define FF_EVENTS 1024
#define FF_G1 2487

static const int32_t atan_18[14] = {32768, 19344, 10221, 5188, 2604, 1303, 652,
                                    326,   163,   81,    41,   20,   10,   5};

// per-clock inputs that the unit samples some clocks after a word
typedef struct {
  int interp_en, slip_en, slip_limit, ff_enable, amp_enable, amp_target;
} ff_hist_t;

// one symbol as tag analysis leaves it in the line
typedef struct {
  int field;
  int entry;
  int forward;
  int pts[2][2];
} ff_sym_t;

typedef struct {
  ff_sym_t sym[8];
  rdm_eq_tag_t tags[8];
  int beats;
  uint32_t a_n, f_n;
} ff_word_t;

// a reference as its block end leaves it, formed in full at the table write
typedef struct {
  int32_t s_re, s_im;
  int centre, len, is_uw, linked, in_step, interp;
  uint32_t a_c, f_n;
  int close_id;
} ff_ref_in_t;

typedef struct {
  int phi, centre;
  int32_t back, fwd;
  int back_valid, fwd_valid;
  int gain;
} ff_entry_t;

enum { EV_DROP_CLOSE, EV_REF, EV_READ };

typedef struct {
  int64_t due;
  int kind;
  int id;
  ff_ref_in_t ref;
  int64_t word;
} ff_event_t;

typedef struct {
  int64_t due;
  int pts[16][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int ref_miss;
  int rot_sat;
} ff_out_t;

static struct {
  int64_t clock;
  int64_t words;
  ff_hist_t hist[FF_HIST];
  ff_word_t line[FF_DELAY_WORDS + 8];
  int64_t line_base;
  ff_event_t events[FF_EVENTS];
  int n_events;
  ff_out_t out[256];
  int out_head, out_count;

  // tag analysis
  uint32_t a_acc;
  int k, pilot_index;
  int32_t sum_re, sum_im;
  int refs_formed;
  int refs_numbered;
  int none_since_ref;
  int frame_uw_entry;
  int frame_interp;
  int last_frame_id;
  int have_frame;
  int prev_start, prev_len;
  int frame_in_step_pending;
  int close_before_sof;

  // references
  int have_ref;
  int prev_phi, prev_centre;
  uint32_t prev_f;
  int32_t u_sum;
  int chain_ok, have_uw, uw_centre, uw_phi;
  int filter_valid;
  int32_t filter;
  int slip_since_uw;
  int prev_uw_interp, prev_uw_slip_seen;
  ff_entry_t table[FF_TABLE];
  int refs_written;
  int close_pending[16];
  int gain_sat;
  int prev_zero, zero_refs;

  // held line of the last symbol that was not FLD_NONE
  int held_theta, held_theta_mid, held_gain;
  int64_t slips;
} ff;

static void ff_reset(void) {
  int64_t clock = ff.clock;
  memset(&ff, 0, sizeof(ff));
  ff.clock = clock;
  ff.k = 127;
  ff.frame_interp = 1;
  ff.held_gain = FF_G1;
}

static int bit_length(uint32_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

// 1/v = r2 2^(-14 - n)
static void recip(uint32_t v, uint32_t *r2, int *n) {
  *n = bit_length(v);
  uint32_t m = *n <= 16 ? v << (16 - *n) : v >> (*n - 16);
  uint32_t r0 = (46261 - ((30840u * m) >> 16)) & 0xFFFF;
  uint32_t r1 = (uint32_t)(((uint64_t)r0 * (32768 - ((m * r0) >> 16))) >> 14) & 0xFFFF;
  *r2 = (uint32_t)(((uint64_t)r1 * (32768 - ((m * r1) >> 16))) >> 14) & 0xFFFF;
}

static int32_t slope(int32_t d, int distance) {
  uint32_t r2;
  int n;
  recip((uint32_t)distance, &r2, &n);
  int64_t p = (int64_t)d * (int64_t)r2;
  return (int32_t)(uint32_t)(p >> (n - 2));
}

static int signed16(int x) { return (int16_t)(uint16_t)(x & 0xFFFF); }

static void push_event(int64_t due, int kind, int id, const ff_ref_in_t *ref, int64_t word) {
  if (ff.n_events == FF_EVENTS) abort();
  ff_event_t *e = &ff.events[ff.n_events++];
  e->due = due;
  e->kind = kind;
  e->id = id;
  if (ref) e->ref = *ref;
  e->word = word;
}

static const ff_hist_t *hist_at(int64_t c) { return &ff.hist[c % FF_HIST]; }

// frame length as the flywheel forms it
static int frame_length(const long long *bank) {
  int uw_len = (int)bank[0], data_len = (int)bank[2], pilot_en = (int)bank[3];
  int pilot_code = (int)bank[4];
  int blocks = pilot_en ? (((data_len - 1) & 4095) >> 5) / (pilot_code + 1) : 0;
  return (uw_len + 96 + data_len + 32 * blocks) & 0xFFFF;
}

static int pilot_turns(int i) {
  rdm_cpx_t p = rdm_pilot_point(i);
  return p.re > 0 ? (p.im > 0 ? 0 : 3) : (p.im > 0 ? 1 : 2);
}

// vectoring cordic on a block sum, 18-bit angle and magnitude
static void vectoring(int32_t sx, int32_t sy, int *angle, int64_t *mag) {
  int64_t x = sx, y = sy;
  int32_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 1 << 17;
  }
  for (int i = 0; i < 14; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += atan_18[i];
    } else {
      x -= ys;
      y += xs;
      z -= atan_18[i];
    }
  }
  *angle = z & 0x3FFFF;
  *mag = x;
}

// tag analysis of one accepted word, clock c
static void analyse(int64_t c, const int pts[][2], int word_pts, uint32_t freq, uint32_t step,
                    const rdm_eq_tag_t *tags, int beats, const long long *banks,
                    int interp_en) {
  ff_word_t *w = &ff.line[ff.words % (FF_DELAY_WORDS + 8)];
  int hi = (int16_t)(freq >> 16);
  uint32_t lo = freq & 0xFFFF, h = step;
  uint32_t f_n = (uint32_t)((int64_t)hi * (int64_t)h + (int64_t)(((uint64_t)lo * h) >> 16));
  w->a_n = ff.a_acc;
  w->f_n = f_n;
  w->beats = beats;
  int has_sof = 0;
  for (int j = 0; j < 8; j++) has_sof |= tags[j].sof;
  if (has_sof) ff.pilot_index = 0;

  for (int j = 0; j < 8; j++) {
    const rdm_eq_tag_t *t = &tags[j];
    const long long *bank = &banks[5 * t->bank];
    int a = (int)((8 * ff.words + j) & 0xFFFF);
    ff_sym_t *s = &w->sym[j];
    w->tags[j] = *t;
    s->field = t->field;
    for (int p = 0; p < 2; p++) {
      int idx = word_pts == 16 ? 2 * j + p : j;
      s->pts[p][0] = pts[idx][0];
      s->pts[p][1] = pts[idx][1];
    }

    if (t->sof) {
      int length = frame_length(bank);
      int in_step = ff.have_frame && a == ((ff.prev_start + ff.prev_len) & 0xFFFF);
      ff.have_frame = 1;
      ff.prev_start = a;
      ff.prev_len = length;
      ff.k = 0;
      ff.sum_re = ff.sum_im = 0;
      ff.frame_uw_entry = ff.refs_numbered;
      ff.frame_interp = interp_en;
      ff.frame_in_step_pending = in_step;
      ff.close_before_sof = ff.last_frame_id;
    } else if (ff.k < 127) {
      ff.k++;
    }

    // line of the symbol
    int b = ff.refs_numbered;
    int pilot_en = (int)bank[3];
    s->forward = 0;
    switch (t->field) {
      case RDM_FLD_UW:
        s->entry = b;
        break;
      case RDM_FLD_PILOT:
        s->entry = ff.frame_interp ? b : ff.frame_uw_entry;
        break;
      case RDM_FLD_HDR:
        s->entry = b - 1;
        break;
      case RDM_FLD_DATA:
      case RDM_FLD_DROP:
        if (!ff.frame_interp) {
          s->entry = ff.frame_uw_entry;
        } else {
          s->entry = b - 1;
          s->forward = pilot_en;
        }
        break;
      default:
        s->entry = -1;
        ff.none_since_ref = 1;
        break;
    }

    // known symbols and block ends
    if (t->field == RDM_FLD_UW || t->field == RDM_FLD_PILOT) {
      const int *y = pts[word_pts == 16 ? 2 * j : j];
      int32_t u = y[0] + y[1], v = y[1] - y[0], zr, zi;
      int len, end;
      if (t->field == RDM_FLD_PILOT) {
        int q = pilot_turns(ff.pilot_index);
        zr = q == 0 ? u : q == 1 ? v : q == 2 ? -u : -v;
        zi = q == 0 ? v : q == 1 ? -u : q == 2 ? -v : u;
        end = ff.pilot_index == 31;
        len = 32;
        ff.pilot_index = (ff.pilot_index + 1) & 31;
      } else {
        int odd = ff.k & 1;
        zr = odd ? v : u;
        zi = odd ? -u : v;
        if ((((uint64_t)bank[1]) >> (ff.k & 63)) & 1) {
          zr = -zr;
          zi = -zi;
        }
        len = (int)bank[0];
        end = ff.k == len - 1;
      }
      ff.sum_re += zr;
      ff.sum_im += zi;
      if (end) {
        ff_ref_in_t r;
        memset(&r, 0, sizeof(r));
        r.s_re = ff.sum_re;
        r.s_im = ff.sum_im;
        r.centre = (2 * a - len + 1) & 0xFFFF;
        r.len = len;
        r.is_uw = t->field == RDM_FLD_UW;
        r.linked = ff.refs_formed > 0 && !ff.none_since_ref;
        r.in_step = ff.frame_in_step_pending;
        r.interp = ff.frame_interp;
        r.a_c = w->a_n + (uint32_t)(2 * j + 1 - len) * f_n;
        r.f_n = f_n;
        r.close_id = r.is_uw ? ff.close_before_sof : t->frame_id;
        push_event(c + FF_REF_LAT, EV_REF, 0, &r, 0);
        ff.refs_formed++;
        // a pilot block of a frame without interpolation takes no table entry
        if (r.is_uw || r.interp) ff.refs_numbered++;
        ff.none_since_ref = 0;
        ff.sum_re = ff.sum_im = 0;
      }
    }
    ff.last_frame_id = t->frame_id;
  }
  if (has_sof) {
    for (int j = 0; j < 8; j++)
      if (tags[j].sof) push_event(c + 2, EV_DROP_CLOSE, tags[j].frame_id, NULL, 0);
  }
  ff.a_acc += 16 * f_n;
}

// a reference reaches the table, with the inputs sampled 22, 23 and 26 clocks after its block
static void form_ref(int64_t c, const ff_ref_in_t *r_in) {
  // a reference inside the level floor on both rails is unlinked, and so is the one after it
  ff_ref_in_t r_local = *r_in;
  const ff_ref_in_t *r = &r_local;
  int64_t level_floor = (int64_t)r_in->len << 5;
  int zero = llabs(r_in->s_re) < level_floor && llabs(r_in->s_im) < level_floor;
  r_local.linked = r_in->linked && !zero && !ff.prev_zero;
  ff.prev_zero = zero;
  if (zero) ff.zero_refs++;
  const ff_hist_t *h23 = hist_at(c - FF_REF_LAT + 23);
  int amp_target = hist_at(c - FF_REF_LAT + 22)->amp_target;
  int slip_limit = hist_at(c - FF_REF_LAT + 26)->slip_limit;
  int angle;
  int64_t mag;
  vectoring(r->s_re, r->s_im, &angle, &mag);
  if (zero) angle = 0;
  int phi = ((angle + (int)(r->a_c >> 14) + 2) & 0x3FFFF) >> 2;
  uint32_t b = ff.have_ref ? ff.prev_f : 0;
  int distance = (r->centre - ff.prev_centre) & 0xFFFF;
  int d = signed16(phi - ff.prev_phi - (int)(((uint32_t)(b * (uint32_t)distance)) >> 16));
  int g = ff.refs_written;
  ff_entry_t *e = &ff.table[g % FF_TABLE];
  ff_entry_t *before = &ff.table[(g + FF_TABLE - 1) % FF_TABLE];

  // step slope and the slip check against the filtered unique-word slope
  int32_t s_full = 0;
  if (r->linked) s_full = (int32_t)((uint32_t)slope(d, distance) + b);
  int slip = 0;
  if (r->linked && ff.filter_valid && ff.prev_uw_interp && h23->slip_en && h23->ff_enable &&
      h23->interp_en) {
    int expect = (int)(((uint32_t)(((uint32_t)ff.filter - b) * (uint32_t)distance)) >> 16);
    int err = signed16(d - expect);
    slip = abs(err) > slip_limit;
  }
  if (slip) {
    ff.slips++;
    ff.close_pending[r->close_id & 15] = 1;
  }

  // unique-word chain and filter
  int back_valid;
  int32_t back;
  if (r->is_uw) {
    int chained = r->linked && ff.chain_ok && ff.have_uw && r->in_step;
    int32_t w_full = 0;
    int32_t w_dev = 0;
    if (chained) {
      int32_t d_uw = ff.u_sum + d;
      int uw_distance = (r->centre - ff.uw_centre) & 0xFFFF;
      w_full = (int32_t)((uint32_t)slope(d_uw, uw_distance) + b);
      // the two anchors against the filter's prediction, without the loop's frequency
      int predict = (int)(((uint32_t)ff.filter * (uint32_t)uw_distance) >> 16);
      w_dev = slope(signed16(phi - ff.uw_phi - predict), uw_distance);
    }
    // the filter restarts at the first unique word with interpolation, and at a second
    // slip in a row
    int slip_seen = slip || ff.slip_since_uw;
    int restart = (r->interp && !ff.prev_uw_interp) || (slip_seen && ff.prev_uw_slip_seen);
    if (slip_seen && !restart) {
      back = ff.filter;
      back_valid = ff.filter_valid;
    } else if (chained) {
      if (ff.filter_valid && !restart)
        ff.filter = (int32_t)((uint32_t)ff.filter + (uint32_t)(w_dev >> 3));
      else
        ff.filter = w_full;
      ff.filter_valid = 1;
      back = ff.filter;
      back_valid = 1;
    } else {
      ff.filter_valid = 0;
      back = 0;
      back_valid = 0;
    }
    ff.prev_uw_interp = r->interp;
    ff.prev_uw_slip_seen = slip_seen;
    ff.u_sum = 0;
    ff.chain_ok = 1;
    ff.have_uw = 1;
    ff.uw_centre = r->centre;
    ff.uw_phi = phi;
    ff.slip_since_uw = 0;
  } else {
    back = s_full;
    back_valid = r->linked;
    if (r->linked) {
      ff.u_sum += d;
      if (slip) ff.slip_since_uw = 1;
    } else {
      ff.u_sum = 0;
      ff.chain_ok = 0;
      ff.slip_since_uw = 0;
    }
  }

  // pilot references of a frame without interpolation are not written to the table
  int write = r->is_uw || r->interp;

  // gain from the magnitude
  int gain;
  if (zero) {
    gain = 2487;
  } else {
    uint32_t r2;
    int n;
    recip((uint32_t)mag, &r2, &n);
    uint64_t q = ((uint64_t)r->len * 23170) >> 6;
    uint64_t wq = (q * r2) >> 14;
    uint64_t p = (uint64_t)amp_target * wq;
    uint64_t gg = n >= 3 ? p >> (n - 3) : p << (3 - n);
    gain = gg > 65535 ? 65535 : (int)gg;
    if (gg > 65535 && write) ff.gain_sat++;
  }

  // table write, the entry before takes this step slope forward
  if (write) {
    if (ff.have_ref) {
      before->fwd = s_full;
      before->fwd_valid = r->linked;
    }
    e->phi = phi;
    e->centre = r->centre;
    e->back = back;
    e->back_valid = back_valid;
    e->fwd = 0;
    e->fwd_valid = 0;
    e->gain = gain;
  }
  if (write) ff.refs_written++;
  ff.have_ref = 1;
  ff.prev_phi = phi;
  ff.prev_centre = r->centre;
  ff.prev_f = r->f_n;
}

// rotation of one point by minus a phase, with its gain
static void rotate(const int y[2], int theta, int gain, int out[2], int *sat) {
  int64_t v[2];
  for (int i = 0; i < 2; i++) {
    int64_t t = ((int64_t)y[i] * gain + 2048) >> 12;
    if (t > 131071 || t < -131072) {
      t = t > 0 ? 131071 : -131072;
      (*sat)++;
    }
    v[i] = t;
  }
  int alpha = (-theta) & 0xFFFF;
  int q = ((alpha + 8192) >> 14) & 3;
  int32_t z = (int32_t)(int16_t)(uint16_t)((alpha - q * 16384) & 0xFFFF) * 4;
  int64_t x = q == 0 ? v[0] : q == 1 ? -v[1] : q == 2 ? -v[0] : v[1];
  int64_t yy = q == 0 ? v[1] : q == 1 ? v[0] : q == 2 ? -v[1] : -v[0];
  x *= 4;
  yy *= 4;
  for (int i = 0; i < 14; i++) {
    int64_t xs = x >> i, ys = yy >> i;
    if (z >= 0) {
      x -= ys;
      yy += xs;
      z -= atan_18[i];
    } else {
      x += ys;
      yy -= xs;
      z += atan_18[i];
    }
  }
  int64_t r[2] = {(x + 2) >> 2, (yy + 2) >> 2};
  for (int i = 0; i < 2; i++) {
    if (r[i] > 32767 || r[i] < -32768) {
      r[i] = r[i] > 0 ? 32767 : -32768;
      (*sat)++;
    }
    out[i] = (int)r[i];
  }
}

// a released word reads the table, its output leaves 23 clocks later
static void read_word(int64_t c, int64_t n, int word_pts) {
  const ff_word_t *w = &ff.line[n % (FF_DELAY_WORDS + 8)];
  const ff_hist_t *h = hist_at(c);
  ff_out_t *o = &ff.out[(ff.out_head + ff.out_count) % 256];
  if (ff.out_count == 256) abort();
  ff.out_count++;
  memset(o, 0, sizeof(*o));
  o->due = c + FF_OUT_LAT - FF_READ_LAT;
  o->beats = w->beats;
  for (int j = 0; j < 8; j++) {
    const ff_sym_t *s = &w->sym[j];
    int theta, theta_mid, gain;
    o->tags[j] = w->tags[j];
    if (s->field == RDM_FLD_NONE) {
      theta = ff.held_theta;
      theta_mid = ff.held_theta_mid;
      gain = ff.held_gain;
    } else {
      const ff_entry_t *e = &ff.table[(s->entry + FF_TABLE) % FF_TABLE];
      int valid = s->forward ? e->fwd_valid : e->back_valid;
      // a missing slope takes the applied frequency, a remainder of zero
      int32_t sigma = valid ? (s->forward ? e->fwd : e->back) : (int32_t)w->f_n;
      if (!valid && s->field == RDM_FLD_DATA) o->ref_miss = 1;
      int a = (int)((8 * n + j) & 0xFFFF);
      int t = signed16(2 * a - e->centre);
      uint32_t a_s = w->a_n + (uint32_t)(2 * j) * w->f_n;
      uint32_t p = (uint32_t)sigma * (uint32_t)t + 32768u - a_s;
      theta = (e->phi + (int)(p >> 16)) & 0xFFFF;
      theta_mid = (e->phi + (int)((p + (uint32_t)sigma - w->f_n) >> 16)) & 0xFFFF;
      gain = h->amp_enable ? e->gain : FF_G1;
      ff.held_theta = theta;
      ff.held_theta_mid = theta_mid;
      ff.held_gain = gain;
    }
    if (!h->ff_enable) {
      theta = 0;
      theta_mid = 0;
      gain = FF_G1;
    }
    int pts_here = word_pts == 16 ? 2 : 1;
    for (int p = 0; p < pts_here; p++)
      rotate(s->pts[p], p ? theta_mid : theta, gain, o->pts[word_pts == 16 ? 2 * j + p : j],
             &o->rot_sat);
    // the frame before a slip closes with an aborted end
    if (o->tags[j].eof && ff.close_pending[o->tags[j].frame_id & 15]) {
      o->tags[j].aborted = 1;
      ff.close_pending[o->tags[j].frame_id & 15] = 0;
    }
  }
}

static int event_order(const void *a, const void *b) {
  const ff_event_t *x = (const ff_event_t *)a, *y = (const ff_event_t *)b;
  if (x->due != y->due) return x->due < y->due ? -1 : 1;
  return x->kind - y->kind;
}

// one clock of the unit: inputs of this clock, with step the top 18 bits of i_step, and 1
// when an output word is due in it
int rdm_ff_clock(int rst_n, int valid, const int pts[][2], int word_pts, uint32_t freq,
                 uint32_t step, const rdm_eq_tag_t *tags, int beats,
                 const long long *banks, int ff_enable, int amp_enable, int amp_target,
                 int interp_en, int slip_en, int slip_limit) {
  int64_t c = ff.clock;
  if (!rst_n) {
    ff_reset();
  } else {
    ff_hist_t *h = &ff.hist[c % FF_HIST];
    h->interp_en = interp_en;
    h->slip_en = slip_en;
    h->slip_limit = slip_limit;
    h->ff_enable = ff_enable;
    h->amp_enable = amp_enable;
    h->amp_target = amp_target;
    if (valid) {
      analyse(c, pts, word_pts, freq, step, tags, beats, banks, interp_en);
      if (ff.words >= FF_DELAY_WORDS) push_event(c + FF_READ_LAT, EV_READ, 0, NULL, ff.words - FF_DELAY_WORDS);
      ff.words++;
    }

    // events due now, close drops first, then table writes, then reads
    qsort(ff.events, (size_t)ff.n_events, sizeof(ff_event_t), event_order);
    int done = 0;
    while (done < ff.n_events && ff.events[done].due <= c) {
      ff_event_t *e = &ff.events[done++];
      if (e->kind == EV_DROP_CLOSE) ff.close_pending[e->id & 15] = 0;
      else if (e->kind == EV_REF) form_ref(e->due, &e->ref);
      else read_word(e->due, e->word, word_pts);
    }
    memmove(ff.events, ff.events + done, sizeof(ff_event_t) * (size_t)(ff.n_events - done));
    ff.n_events -= done;
  }
  ff.clock++;
  return ff.out_count > 0 && ff.out[ff.out_head].due <= c;
}

// the oldest output word not yet taken, with 0 when there is none
int rdm_ff_pop(int pts[16][2], rdm_eq_tag_t tags[8], int *beats, int *ref_miss, int *rot_sat,
               long long *due) {
  if (ff.out_count == 0) return 0;
  ff_out_t *o = &ff.out[ff.out_head];
  memcpy(pts, o->pts, sizeof(o->pts));
  memcpy(tags, o->tags, sizeof(o->tags));
  *beats = o->beats;
  *ref_miss = o->ref_miss;
  *rot_sat = o->rot_sat;
  *due = o->due;
  ff.out_head = (ff.out_head + 1) % 256;
  ff.out_count--;
  return 1;
}

long long rdm_ff_get(const char *key) {
  if (!strcmp(key, "slips")) return ff.slips;
  if (!strcmp(key, "gain_sat")) return ff.gain_sat;
  if (!strcmp(key, "zero_refs")) return ff.zero_refs;
  if (!strcmp(key, "pending")) return ff.out_count;
  return -1;
}

// frames closed as aborted before the loop confirmed its frequency, as rdm_carrier marks them
// The loop's confirmed and recheck state come from the design, because the loop has no model.
// Per word, bit s of sof, eof and framed (a field other than none) is symbol s and frame ids
// sit at [4 s +: 4]. Returns the aborted marks to add to the eof symbols of the output word. A
// clear of the loop also marks the last frame started, and a word with the loud mark marks
// every frame that it holds a symbol of.
static uint16_t mark_final, mark_provisional, mark_loud;
static int mark_last_id;

#ifdef __cplusplus
extern "C" {
#endif
int rdm_dpi_carrier_mark(int rst_n, int in_valid, int in_sof, int in_ids, int in_loud,
                         int in_framed, int enable, int clear, int confirmed, int recheck,
                         int recheck_pass, int recheck_fail, int out_valid, int out_eof,
                         int out_ids) {
  uint16_t final_next = mark_final, provisional_next = mark_provisional, loud_next = mark_loud;
  int added = 0, last_id = mark_last_id;
  if (!rst_n) {
    mark_final = 0;
    mark_provisional = 0;
    mark_loud = 0;
    mark_last_id = 0;
    return 0;
  }
  for (int s = 0; s < 8; s++) {
    int id = (int)(((uint32_t)out_ids >> (4 * s)) & 15);
    if (out_valid && (out_eof >> s & 1)) {
      if ((mark_final | mark_provisional | mark_loud) >> id & 1) added |= 1 << s;
      final_next &= (uint16_t)~(1u << id);
      provisional_next &= (uint16_t)~(1u << id);
      loud_next &= (uint16_t)~(1u << id);
    }
  }
  for (int s = 0; s < 8; s++) {
    int id = (int)(((uint32_t)in_ids >> (4 * s)) & 15);
    if (in_valid && (in_sof >> s & 1)) {
      final_next = (uint16_t)((final_next & ~(1u << id)) | ((enable && !confirmed) ? 1u << id : 0));
      provisional_next = (uint16_t)((provisional_next & ~(1u << id)) |
                                    ((enable && confirmed && recheck) ? 1u << id : 0));
      loud_next &= (uint16_t)~(1u << id);
      last_id = id;
    }
  }
  for (int s = 0; s < 8; s++) {
    int id = (int)(((uint32_t)in_ids >> (4 * s)) & 15);
    if (in_valid && in_loud && (in_framed >> s & 1)) loud_next |= (uint16_t)(1u << id);
  }
  if (enable && clear) final_next |= (uint16_t)(1u << mark_last_id);
  if (recheck_fail) final_next |= provisional_next;
  if (recheck_pass || recheck_fail) provisional_next = 0;
  mark_final = final_next;
  mark_provisional = provisional_next;
  mark_loud = loud_next;
  mark_last_id = last_id;
  return added;
}
#ifdef __cplusplus
}
#endif
