// carrier tracking section model, one call per clock with the unit's port values of that clock
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "rdm_model.h"

#define LINE 32
#define SLOTS 64
#define DECISIONS 4

static const int64_t atan_table[14] = {32768, 19344, 10221, 5188, 2604, 1303, 652,
                                       326,   163,   81,    41,   20,   10,   5};
static const int64_t inv_table[9] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192};

static int64_t sat16(int64_t x, int *sat) {
  if (x > 32767 || x < -32768) (*sat)++;
  return x > 32767 ? 32767 : x < -32768 ? -32768 : x;
}

// y turned by minus the angle a, 2^16 is one turn
static void derotate(int a, int64_t re, int64_t im, int64_t *ro, int64_t *io, int *sat) {
  static int cos_t[256], sin_t[256], ready;
  if (!ready) {
    for (int m = 0; m < 256; m++) {
      cos_t[m] = (int)lround(16384.0 * cos(2 * M_PI * m / 1024.0));
      sin_t[m] = (int)lround(16384.0 * sin(2 * M_PI * m / 1024.0));
    }
    ready = 1;
  }
  int c = ((a + 32) & 0xFFFF) >> 6;
  int q = c >> 8, m = c & 255;
  int64_t cs, sn;
  switch (q) {
    case 0: cs = cos_t[m]; sn = sin_t[m]; break;
    case 1: cs = -sin_t[m]; sn = cos_t[m]; break;
    case 2: cs = -cos_t[m]; sn = -sin_t[m]; break;
    default: cs = sin_t[m]; sn = -cos_t[m]; break;
  }
  *ro = sat16((re * cs + im * sn + 8192) >> 14, sat);
  *io = sat16((im * cs - re * sn + 8192) >> 14, sat);
}

static int vector_angle(int64_t zr, int64_t zi) {
  int64_t x = zr, y = zi, z = 0;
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
      z += atan_table[i];
    } else {
      x -= ys;
      y += xs;
      z -= atan_table[i];
    }
  }
  return (int)((((z + 2) % (1 << 18)) + (1 << 18)) % (1 << 18) >> 2);
}

typedef struct {
  int active;
  int64_t t;
  int syms[8][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int a;
  int epoch;
  int c_entry;
  int c_prev_entry;
  int sof_at;
  int abort_lane;
} word_t;

static struct {
  int64_t cycle;
  uint32_t theta;
  int64_t f;
  int anchored;
  int j;
  int j_uw;
  int k;
  int64_t zr, zi;
  int epoch;
  int c[4];
  int uw_error;
  word_t words[SLOTS];
  int64_t seq_in;
  int64_t line_words;
  int last_eof_slot, last_eof_lane;
  int64_t last_eof_seq;
  int abort_slot, abort_lane;
  // pending loop updates and decisions by clock
  int64_t upd_t[SLOTS];
  int64_t upd_e[SLOTS];
  int upd_n[SLOTS];
  // decisions in flight, more than one while words arrive faster than one unique word per
  // decision latency (a flush after a dropout)
  struct {
    int64_t t;
    int d;
    int j_uw;
    int epoch;
    int abort_slot, abort_lane;
  } dec[DECISIONS];
  int64_t apply_t;
  int apply_d;
  int apply_slip;
  int apply_epoch;
  int apply_abort_slot, apply_abort_lane;
  int uw_epoch;
  int uw_abort_slot, uw_abort_lane;
  int pending_slip_evt;
  // int_sat pulses still to come, bit k for k clocks on (latency table of the chapter)
  uint32_t int_sat_due;
  // words leaving the line, by the clock of o_valid
  int64_t out_t[SLOTS];
  int out_slot[SLOTS];
  int was_enabled;
} tr;

void rdm_track_reset(void) {
  memset(&tr, 0, sizeof(tr));
  tr.last_eof_slot = tr.abort_slot = tr.apply_abort_slot = tr.uw_abort_slot = -1;
  for (int i = 0; i < DECISIONS; i++) tr.dec[i].t = -1;
  tr.apply_t = -1;
  for (int i = 0; i < SLOTS; i++) tr.upd_t[i] = tr.out_t[i] = -1;
}

int rdm_track_clock(int rst_n, const rdm_track_in_t *in, rdm_track_out_t *out) {
  int64_t t = tr.cycle;
  memset(out, 0, sizeof(*out));
  if (!rst_n) {
    rdm_track_reset();
    tr.cycle = t + 1;
    return 0;
  }
  int frozen = in->hold || in->dropout_active;
  if (in->dropout_start || !in->enable) tr.anchored = 0;

  // status of this clock
  out->phase = (int)(int16_t)(tr.theta >> 16);
  out->freq = (int)(int16_t)(uint16_t)((uint64_t)tr.f >> 8);
  out->uw_error = tr.uw_error;

  // a word on the inputs takes the angle of this clock
  if (in->valid) {
    int slot = (int)(tr.seq_in % SLOTS);
    word_t *w = &tr.words[slot];
    memset(w, 0, sizeof(*w));
    w->active = 1;
    w->t = t;
    w->beats = in->beats;
    w->a = (int)(tr.theta >> 16);
    w->sof_at = -1;
    w->abort_lane = -1;
    for (int s = 0; s < 8; s++) {
      w->syms[s][0] = in->syms[s][0];
      w->syms[s][1] = in->syms[s][1];
      w->tags[s] = in->tags[s];
    }

    // epochs and the eof that a later slip aborts
    for (int s = 0; s < 8; s++)
      if (in->tags[s].sof) {
        w->sof_at = s;
        break;
      }
    if (w->sof_at >= 0) {
      w->c_prev_entry = tr.c[tr.epoch];
      tr.epoch = (tr.epoch + 1) & 3;
    }
    w->epoch = tr.epoch;
    w->c_entry = tr.c[tr.epoch];

    // detector
    int64_t p = 0;
    int n = 0, uw_last = 0, sat = 0, has_uw = 0;
    for (int s = 0; s < 8; s++) {
      const rdm_eq_tag_t *g = &in->tags[s];
      int64_t re, im;
      derotate(w->a, in->syms[s][0], in->syms[s][1], &re, &im, &sat);
      if (g->sof) {
        tr.k = 0;
        tr.zr = tr.zi = 0;
        // only the frame whose eof is in this word or the word before is still in the line
        int adjacent = tr.last_eof_slot >= 0 && tr.seq_in - tr.last_eof_seq <= 1;
        tr.uw_abort_slot = adjacent ? tr.last_eof_slot : -1;
        tr.uw_abort_lane = adjacent ? tr.last_eof_lane : -1;
        tr.uw_epoch = tr.epoch;
      }
      if (g->field == RDM_FLD_DATA || g->field == RDM_FLD_DROP) {
        int dr, di;
        rdm_slice(in->modulation[g->bank], in->ring1, in->ring2, in->has_apsk, (int)re, (int)im,
                  &dr, &di);
        p += im * dr - re * di;
        n++;
      }
      if (g->field == RDM_FLD_UW && tr.k < in->uw_len[g->bank]) {
        int neg = (int)((in->uw[g->bank] >> tr.k) & 1);
        int64_t vr = (tr.k & 1) ? im : re, vi = (tr.k & 1) ? -re : im;
        tr.zr += neg ? -vr : vr;
        tr.zi += neg ? -vi : vi;
        has_uw = 1;
        if (tr.k == in->uw_len[g->bank] - 1) uw_last = 1;
      }
      if (g->eof) {
        tr.last_eof_slot = slot;
        tr.last_eof_lane = s;
        tr.last_eof_seq = tr.seq_in;
      }
      if (tr.k < 1 << 20) tr.k++;
    }
    if (sat) tr.int_sat_due |= 1u << 5;
    if (has_uw) tr.j_uw = tr.j;
    int u = (int)(tr.seq_in % SLOTS);
    tr.upd_t[u] = t + 10;
    tr.upd_n[u] = n;
    tr.upd_e[u] = n ? (p * inv_table[n]) >> 16 : 0;
    if (uw_last) {
      int i = 0;
      while (i < DECISIONS - 1 && tr.dec[i].t >= 0) i++;
      if (tr.dec[i].t >= 0) fprintf(stderr, "rdm_track: more than %d decisions in flight\n", DECISIONS);
      tr.dec[i].t = t + 15;
      tr.dec[i].d = vector_angle(tr.zr, tr.zi);
      tr.dec[i].j_uw = tr.j_uw;
      tr.dec[i].epoch = tr.uw_epoch;
      tr.dec[i].abort_slot = tr.uw_abort_slot;
      tr.dec[i].abort_lane = tr.uw_abort_lane;
    }

    // the word 32 before this one leaves the line when this one enters it, 3 clocks on
    if (tr.seq_in >= LINE) {
      int leave = (int)((tr.seq_in - LINE) % SLOTS);
      tr.out_t[leave] = t + 6;
    }
    tr.seq_in++;
  }

  // words on the outputs
  for (int i = 0; i < SLOTS; i++) {
    if (tr.out_t[i] != t) continue;
    word_t *w = &tr.words[i];
    int sat = 0;
    int now = tr.c[w->epoch] - w->c_entry;
    int prev_epoch = (w->epoch + 3) & 3;
    int before = tr.c[prev_epoch] - w->c_prev_entry;
    for (int s = 0; s < 8; s++) {
      int a = w->a + ((w->sof_at >= 0 && s < w->sof_at) ? before : now);
      int64_t re, im;
      derotate(a & 0xFFFF, w->syms[s][0], w->syms[s][1], &re, &im, &sat);
      out->syms[s][0] = (int)re;
      out->syms[s][1] = (int)im;
      out->tags[s] = w->tags[s];
      if (s == w->abort_lane) {
        out->tags[s].aborted = 1;
        out->slip_abort = 1;
      }
    }
    out->beats = w->beats;
    out->valid = 1;
    if (sat) tr.int_sat_due |= 1u << 2;
    w->active = 0;
    tr.out_t[i] = -1;
  }

  // loop updates and the unique-word decision of this clock
  int64_t d_theta = 0;
  int64_t f = tr.f;
  int limited = 0;
  for (int i = 0; i < SLOTS; i++) {
    if (tr.upd_t[i] != t) continue;
    tr.upd_t[i] = -1;
    if (frozen || !in->enable || !tr.anchored) continue;
    if (tr.upd_n[i] > 0) {
      int64_t e = tr.upd_e[i];
      f += e >> in->ki_shift;
      int64_t lim = ((int64_t)1 << 23) - 1;
      if (f > lim || f < -lim) {
        f = f > lim ? lim : -lim;
        limited = 1;
      }
      d_theta += f + (e >> in->kp_shift);
    } else {
      d_theta += f;
    }
  }
  out->slip = tr.pending_slip_evt;
  tr.pending_slip_evt = 0;

  // a decision applied in the clock after it, to theta, the epoch sums and the abort
  if (tr.apply_t == t) {
    tr.apply_t = -1;
    int d = tr.apply_d;
    if (tr.apply_slip && tr.apply_abort_slot >= 0 && tr.words[tr.apply_abort_slot].active)
      tr.words[tr.apply_abort_slot].abort_lane = tr.apply_abort_lane;
    d_theta += (int64_t)d * 65536;
    tr.j = (tr.j + d) & 0xFFFF;
    tr.c[tr.apply_epoch] = (tr.c[tr.apply_epoch] + d) & 0xFFFF;
  }
  for (int i = 0; i < DECISIONS; i++) {
    if (tr.dec[i].t != t) continue;
    tr.dec[i].t = -1;
    int d = (int)(int16_t)(uint16_t)((tr.dec[i].d - 8192 - (tr.j - tr.dec[i].j_uw)) & 0xFFFF);
    tr.uw_error = d;
    if (!frozen && in->enable) {
      tr.apply_epoch = tr.dec[i].epoch;
      tr.apply_abort_slot = tr.dec[i].abort_slot;
      tr.apply_abort_lane = tr.dec[i].abort_lane;
      tr.apply_slip = tr.anchored && (d > in->slip_limit || -d > in->slip_limit);
      tr.pending_slip_evt = tr.apply_slip;
      tr.anchored = 1;
      tr.apply_t = t + 1;
      tr.apply_d = d;
    }
  }
  if (limited) tr.int_sat_due |= 1u << 1;
  out->int_sat = (int)(tr.int_sat_due & 1u);
  tr.int_sat_due >>= 1;
  if (!in->enable) {
    tr.theta = 0;
    tr.f = 0;
  } else {
    tr.theta = (uint32_t)((int64_t)tr.theta + d_theta);
    tr.f = f;
  }
  tr.cycle = t + 1;
  return out->valid;
}
