#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"
#include "svdpi.h"

// exported to the testbench with c linkage, also when built as c++
#ifdef __cplusplus
extern "C" {
#endif

static rdm_chan_cfg_t chan_cfg;
static rdm_frame_cfg_t frame_cfg;
static rdm_frx_cfg_t frx_cfg;
static int configured;
static int frx_enable;

// llr scoreboard state
typedef struct {
  int64_t frames;
  int64_t aborted;
  int64_t lost;
  int64_t bits;
  int64_t bit_errors;
  int64_t zero_llrs;
  int64_t structure_errors;
  int64_t unmatched;
  int64_t last_number;
} sb_stats_t;

static sb_stats_t sb;
static int sb_llr[2 * RDM_DATA_MAX + 16];
static int sb_counts[RDM_DATA_MAX];
static int sb_beats;
static int sb_symbols;
static int sb_overflow;
static int sb_verbose = 1;
static int sb_resync;

// timing error record
static double *te_err;
static int64_t te_count;
static int64_t te_cap;
static double te_offset;

static void defaults(void) {
  if (configured) return;
  configured = 1;
  rdm_chan_defaults(&chan_cfg);
  frame_cfg.uw_len = 32;
  frame_cfg.uw = 0x1ACFFC1Dull;
  frame_cfg.data_len = 2048;
  frame_cfg.pilot_en = 0;
  frame_cfg.pilot_code = 31;
  frame_cfg.modulation = RDM_MOD_QPSK;
  frame_cfg.seed = 1;
  frx_cfg.taps = 49;
  frx_cfg.bnt = 1e-3;
  frx_cfg.zeta = 2.0;
  frx_cfg.skip = 20000;
}

void rdm_dpi_chan_set(const char *key, double value) {
  defaults();
  if (!strcmp(key, "sps")) chan_cfg.sps = value;
  else if (!strcmp(key, "rolloff")) chan_cfg.rolloff = value;
  else if (!strcmp(key, "ppm")) chan_cfg.ppm = value;
  else if (!strcmp(key, "delay")) chan_cfg.delay = value;
  else if (!strcmp(key, "cfo")) chan_cfg.cfo = value;
  else if (!strcmp(key, "cfo_rate")) chan_cfg.cfo_rate = value;
  else if (!strcmp(key, "phase")) chan_cfg.phase = value;
  else if (!strcmp(key, "esn0_db")) chan_cfg.esn0_db = value;
  else if (!strcmp(key, "noise_en")) chan_cfg.noise_en = value != 0.0;
  else if (!strcmp(key, "iq_gain_db")) chan_cfg.iq_gain_db = value;
  else if (!strcmp(key, "iq_phase_deg")) chan_cfg.iq_phase_deg = value;
  else if (!strcmp(key, "allpass")) chan_cfg.allpass = value;
  else if (!strcmp(key, "level")) chan_cfg.level = value;
  else if (!strcmp(key, "seed")) chan_cfg.seed = (uint64_t)value;
  else if (!strcmp(key, "frx")) frx_enable = value != 0.0;
  else if (!strcmp(key, "frx_bnt")) frx_cfg.bnt = value;
  else if (!strcmp(key, "frx_skip")) frx_cfg.skip = (int64_t)value;
  else {
    fprintf(stderr, "rdm_dpi_chan_set: unknown key %s\n", key);
    exit(2);
  }
}

void rdm_dpi_frame_set(const char *key, long long value) {
  defaults();
  if (!strcmp(key, "uw_len")) frame_cfg.uw_len = (int)value;
  else if (!strcmp(key, "uw")) frame_cfg.uw = (uint64_t)value;
  else if (!strcmp(key, "data_len")) frame_cfg.data_len = (int)value;
  else if (!strcmp(key, "pilot_en")) frame_cfg.pilot_en = (int)value;
  else if (!strcmp(key, "pilot_code")) frame_cfg.pilot_code = (int)value;
  else if (!strcmp(key, "modulation")) frame_cfg.modulation = (int)value;
  else if (!strcmp(key, "seed")) frame_cfg.seed = (uint64_t)value;
  else {
    fprintf(stderr, "rdm_dpi_frame_set: unknown key %s\n", key);
    exit(2);
  }
}

void rdm_dpi_start(void) {
  defaults();
  rdm_chan_init(&chan_cfg, &frame_cfg);
  frx_cfg.sps = chan_cfg.sps;
  frx_cfg.rolloff = chan_cfg.rolloff;
  frx_cfg.level = chan_cfg.level;
  if (frx_enable) rdm_frx_init(&frx_cfg);
  memset(&sb, 0, sizeof(sb));
  sb.last_number = -1;
  sb_beats = sb_symbols = sb_overflow = 0;
  te_count = 0;
  rdm_dm_reset();
}

void rdm_dpi_set_esn0(double esn0_db, int noise_en) { rdm_chan_set_esn0(esn0_db, noise_en); }

void rdm_dpi_sample(int *re, int *im) {
  rdm_chan_next(NULL, re, im);
  if (frx_enable) rdm_frx_sample(*re, *im);
}

long long rdm_dpi_samples(void) { return rdm_chan_samples(); }

double rdm_dpi_theory_ber(double esn0_db) { return rdm_qpsk_ber(esn0_db); }

double rdm_dpi_esn0_for_ber(double ber) { return rdm_qpsk_esn0_for_ber(ber); }

long long rdm_dpi_tx_frames(void) { return rdm_chan_tx_frames(); }

int rdm_dpi_frame_length(void) { return rdm_frame_length(&frame_cfg); }

void rdm_dpi_frx_clear(void) {
  if (frx_enable) rdm_frx_clear();
}

double rdm_dpi_frx_get(const char *key) {
  rdm_frx_result_t r;
  if (!frx_enable) return -1.0;
  rdm_frx_result(&r);
  if (!strcmp(key, "timing_rms")) return r.timing_rms;
  if (!strcmp(key, "timing_mean")) return r.timing_mean;
  if (!strcmp(key, "ber")) return r.bits ? (double)r.bit_errors / r.bits : -1.0;
  if (!strcmp(key, "bits")) return (double)r.bits;
  return -1.0;
}

// beat counts expected for a frame whose first data symbol sits in lane a
static int expected_counts(int a, int *counts) {
  int data_and_pilots = frame_cfg.data_len + rdm_frame_pilot_count(&frame_cfg);
  int spacing = RDM_PILOT_SYMS * (frame_cfg.pilot_code + 1);
  int n = 0, word = -1, d = 0;
  for (int i = 0; i < data_and_pilots; i++) {
    int block = spacing + RDM_PILOT_SYMS;
    int is_data = !frame_cfg.pilot_en || (i % block) < spacing;
    if (!is_data) continue;
    int w = (a + i) / 8;
    if (w != word) {
      word = w;
      counts[n++] = 0;
    }
    counts[n - 1]++;
    d++;
  }
  return n;
}

static void sb_frame_done(int aborted) {
  int errors = 0;
  if (sb_overflow || sb_symbols != frame_cfg.data_len) {
    if (!aborted) {
      if (sb_verbose)
        fprintf(stderr, "scoreboard: frame with %d data symbols, %d expected\n", sb_symbols,
                frame_cfg.data_len);
      sb.structure_errors++;
    }
  } else {
    // beat pattern must match one lane alignment
    int ok = 0;
    static int counts[RDM_DATA_MAX];
    for (int a = 0; a < 8 && !ok; a++) {
      int n = expected_counts(a, counts);
      ok = n == sb_beats && !memcmp(counts, sb_counts, sizeof(int) * n);
    }
    if (!ok && !aborted) {
      if (sb_verbose) fprintf(stderr, "scoreboard: beat counts fit no lane alignment\n");
      sb.structure_errors++;
    }
  }

  if (aborted) {
    sb.aborted++;
  } else if (sb_symbols == frame_cfg.data_len) {
    // the transmitted frame nearest in bits, later than the last one matched
    int64_t best = -1;
    int best_errors = 1 << 30;
    for (int64_t n = sb.last_number + 1; n < rdm_chan_tx_frames(); n++) {
      const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
      if (!f || f->data_len != sb_symbols) continue;
      int e = 0;
      for (int i = 0; i < 2 * sb_symbols; i++) e += (sb_llr[i] <= 0) != (f->bits[i] != 0);
      if (e < best_errors) {
        best_errors = e;
        best = n;
      }
    }
    if (best < 0 || best_errors > sb_symbols / 2) {
      if (sb_verbose)
        fprintf(stderr, "scoreboard: frame matches no transmitted frame (%d bit errors)\n",
                best_errors);
      sb.unmatched++;
    } else {
      if (sb.last_number >= 0 && !sb_resync) sb.lost += best - sb.last_number - 1;
      sb_resync = 0;
      sb.last_number = best;
      sb.frames++;
      sb.bits += 2 * sb_symbols;
      sb.bit_errors += best_errors;
      for (int i = 0; i < 2 * sb_symbols; i++) sb.zero_llrs += sb_llr[i] == 0;
      errors = best_errors;
    }
  }
  (void)errors;
  sb_beats = sb_symbols = sb_overflow = 0;
}

// one llr beat off the port, with 1 returned when it closes a frame
int rdm_dpi_beat(const svBitVecVal *tdata, int count, int last, int aborted) {
  if (count < 1 || count > 8) {
    if (sb_verbose) fprintf(stderr, "scoreboard: beat count %d\n", count);
    sb.structure_errors++;
  }
  if (sb_beats < RDM_DATA_MAX) sb_counts[sb_beats] = count;
  sb_beats++;
  for (int j = 0; j < count && j < 8; j++) {
    for (int b = 0; b < 2; b++) {
      int pos = 30 * j + 6 * b;
      uint32_t raw = 0;
      for (int i = 0; i < 6; i++) raw |= ((tdata[(pos + i) / 32] >> ((pos + i) % 32)) & 1u) << i;
      int v = (raw & 0x20) ? (int)raw - 64 : (int)raw;
      if (sb_symbols < RDM_DATA_MAX) sb_llr[2 * sb_symbols + b] = v;
    }
    if (sb_symbols < RDM_DATA_MAX)
      sb_symbols++;
    else
      sb_overflow = 1;
  }
  if (last) {
    sb_frame_done(aborted);
    return 1;
  }
  return 0;
}

void rdm_dpi_sb_clear(void) {
  int64_t last = sb.last_number;
  memset(&sb, 0, sizeof(sb));
  sb.last_number = last;
}

long long rdm_dpi_sb_get(const char *key) {
  if (!strcmp(key, "frames")) return sb.frames;
  if (!strcmp(key, "aborted")) return sb.aborted;
  if (!strcmp(key, "lost")) return sb.lost;
  if (!strcmp(key, "bits")) return sb.bits;
  if (!strcmp(key, "bit_errors")) return sb.bit_errors;
  if (!strcmp(key, "zero_llrs")) return sb.zero_llrs;
  if (!strcmp(key, "structure_errors")) return sb.structure_errors;
  if (!strcmp(key, "unmatched")) return sb.unmatched;
  if (!strcmp(key, "open_beats")) return sb_beats;
  fprintf(stderr, "rdm_dpi_sb_get: unknown key %s\n", key);
  exit(2);
}

void rdm_dpi_sb_verbose(int on) { sb_verbose = on; }

// a reset of the block cuts the frame that was leaving, and the frames sent while the
// block was in reset or acquiring again are not counted as lost
void rdm_dpi_sb_cut(void) {
  sb_beats = sb_symbols = sb_overflow = 0;
  sb_resync = 1;
}

// timing error of one interpolation instant, in samples at the matched filter input
void rdm_dpi_instant(double t) {
  double x = (t - rdm_chan_symbol_time(0)) / rdm_chan_symbol_period();
  double e = x - floor(x + 0.5);
  if (te_count == te_cap) {
    te_cap = te_cap ? 2 * te_cap : 1 << 16;
    te_err = (double *)realloc(te_err, sizeof(double) * te_cap);
  }
  te_err[te_count++] = e;
}

void rdm_dpi_timing_clear(void) { te_count = 0; }

// on-time errors in symbol periods, taken modulo a period around their circular mean
double rdm_dpi_timing_get(const char *key) {
  double c = 0.0, s = 0.0;
  for (int64_t i = 0; i < te_count; i++) {
    c += cos(2 * M_PI * te_err[i]);
    s += sin(2 * M_PI * te_err[i]);
  }
  te_offset = atan2(s, c) / (2 * M_PI);
  double sum = 0.0, sq = 0.0;
  for (int64_t i = 0; i < te_count; i++) {
    double d = te_err[i] - te_offset;
    d -= floor(d + 0.5);
    sum += d;
    sq += d * d;
  }
  if (!strcmp(key, "count")) return (double)te_count;
  if (!te_count) return -1.0;
  double mean = sum / te_count;
  if (!strcmp(key, "rms")) return sqrt(sq / te_count - mean * mean);
  if (!strcmp(key, "mean")) return te_offset + mean;
  return -1.0;
}

// demapper model, one word staged symbol by symbol
static rdm_dm_sym_t dm_syms[8];
static rdm_dm_beat_t dm_beat;

void rdm_dpi_dm_reset(void) { rdm_dm_reset(); }

void rdm_dpi_dm_sym(int s, int re, int im, int field, int eof, int aborted, int frame_id) {
  rdm_dm_sym_t x = {re, im, field, eof, aborted, frame_id};
  dm_syms[s & 7] = x;
}

int rdm_dpi_dm_word(int beats, int mer_win, int nvar_override, int nvar) {
  rdm_dm_word(dm_syms, beats, mer_win, nvar_override, nvar, &dm_beat);
  return dm_beat.valid;
}

int rdm_dpi_dm_llr(int j, int b) { return dm_beat.llr[j & 7][b % 5]; }

int rdm_dpi_dm_get(const char *key) {
  if (!strcmp(key, "count")) return dm_beat.count;
  if (!strcmp(key, "first")) return dm_beat.first;
  if (!strcmp(key, "last")) return dm_beat.last;
  if (!strcmp(key, "aborted")) return dm_beat.aborted;
  if (!strcmp(key, "frame_id")) return dm_beat.frame_id;
  if (!strcmp(key, "beats")) return dm_beat.beats;
  if (!strcmp(key, "llr_sat")) return dm_beat.llr_sat;
  if (!strcmp(key, "mer_done")) return dm_beat.mer_done;
  if (!strcmp(key, "mer_sig")) return (int)dm_beat.mer_sig;
  if (!strcmp(key, "mer_err")) return (int)dm_beat.mer_err;
  if (!strcmp(key, "nvar")) return dm_beat.nvar;
  fprintf(stderr, "rdm_dpi_dm_get: unknown key %s\n", key);
  exit(2);
}

#ifdef __cplusplus
}
#endif
