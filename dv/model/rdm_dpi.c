#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"
#include "rdm_svbits.h"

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
  int64_t abort_layout_errors;
  int64_t abort_excess;
  int64_t channel_bit_errors;
  int64_t last_number;
} sb_stats_t;

static sb_stats_t sb;
static int sb_llr[RDM_DATA_MAX][RDM_BITS_MAX];
static int64_t sb_frames_mod[4];
static int64_t sb_pad_errors;
static int sb_counts[RDM_DATA_MAX];
static int sb_beats;
static int sb_symbols;
static int sb_overflow;
static int sb_verbose = 1;
static int sb_resync;
// unmatched frames since the start of the run, which no clear or restart forgets
static int64_t sb_unmatched_run;
// kind and transmitted frame of the last frames closed at the port, which no clear forgets
#define SB_HISTORY 64
enum { SB_CLEAN, SB_BIT_ERRORS, SB_ABORTED, SB_UNMATCHED, SB_STRUCTURE };
static struct {
  int kind;
  int64_t number;
} sb_history[SB_HISTORY];
static int64_t sb_closed;

// timing error record
static double *te_err;
static int64_t te_count;
static int64_t te_cap;
static double te_offset;

// mer of the final soft symbols against the channel's symbols, frame by frame
static struct {
  int count;
  double y[RDM_DATA_MAX][2];
  int64_t last_number;
  int64_t frames;
  int64_t unmatched;
  double sig, err, seg_sig, seg_err, worst_db, fit_err, cfit_err, phase_sum;
} mer;

static double mer_db(double sig, double err) { return err > 0 ? 10 * log10(sig / err) : 200.0; }

static void mer_frame_done(void) {
  const rdm_tx_frame_t *best = NULL;
  double best_err = 1e300;
  for (int64_t n = mer.last_number + 1; n < rdm_chan_tx_frames(); n++) {
    const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
    if (!f || f->data_len != mer.count) continue;
    double e = 0.0;
    int d = 0;
    for (int k = 0; k < f->length && d < mer.count; k++) {
      if (f->field[k] != RDM_FLD_DATA) continue;
      double er = mer.y[d][0] - f->sym[k].re, ei = mer.y[d][1] - f->sym[k].im;
      e += er * er + ei * ei;
      d++;
    }
    if (e < best_err) {
      best_err = e;
      best = f;
    }
  }
  if (!best || best_err > 0.5 * mer.count) {
    mer.unmatched++;
    mer.count = 0;
    return;
  }
  mer.last_number = best->number;

  // last segment, the data after the last pilot block
  int spacing = RDM_PILOT_SYMS * (best->pilot_code + 1);
  int seg_start = best->pilot_en ? spacing * ((best->data_len - 1) / spacing) : 0;
  double sig = 0.0, err = 0.0, cross = 0.0, power = 0.0;
  int d = 0;
  for (int k = 0; k < best->length && d < mer.count; k++) {
    if (best->field[k] != RDM_FLD_DATA) continue;
    const rdm_cpx_t *x = &best->sym[k];
    double er = mer.y[d][0] - x->re, ei = mer.y[d][1] - x->im;
    double ps = x->re * x->re + x->im * x->im;
    sig += ps;
    err += er * er + ei * ei;
    cross += mer.y[d][0] * x->re + mer.y[d][1] * x->im;
    power += mer.y[d][0] * mer.y[d][0] + mer.y[d][1] * mer.y[d][1];
    if (d >= seg_start) {
      mer.seg_sig += ps;
      mer.seg_err += er * er + ei * ei;
    }
    d++;
  }
  // error left after the best complex gain of the frame, to tell a static phase from noise
  double cr = 0.0, ci = 0.0;
  d = 0;
  for (int k = 0; k < best->length && d < mer.count; k++) {
    if (best->field[k] != RDM_FLD_DATA) continue;
    cr += mer.y[d][0] * best->sym[k].re + mer.y[d][1] * best->sym[k].im;
    ci += mer.y[d][1] * best->sym[k].re - mer.y[d][0] * best->sym[k].im;
    d++;
  }
  mer.cfit_err += sig - (cr * cr + ci * ci) / (power > 0 ? power : 1.0);
  mer.phase_sum += atan2(ci, cr);
  mer.sig += sig;
  mer.err += err;
  // error left after the best real gain, to tell a gain error from noise
  mer.fit_err += sig - cross * cross / (power > 0 ? power : 1.0);
  double db = mer_db(sig, err);
  if (mer.frames == 0 || db < mer.worst_db) mer.worst_db = db;
  mer.frames++;
  mer.count = 0;
}

// one final soft symbol with its tag, unit amplitude at 4096
void rdm_dpi_mer_sym(int re, int im, int field, int eof) {
  if (field == RDM_FLD_DATA && mer.count < RDM_DATA_MAX) {
    mer.y[mer.count][0] = re / 4096.0;
    mer.y[mer.count][1] = im / 4096.0;
    mer.count++;
  }
  if (eof) {
    if (field == RDM_FLD_DATA) mer_frame_done();
    mer.count = 0;
  }
}

void rdm_dpi_mer_clear(void) {
  int64_t last = mer.last_number;
  memset(&mer, 0, sizeof(mer));
  mer.last_number = last;
}

double rdm_dpi_mer_get(const char *key) {
  if (!strcmp(key, "frames")) return (double)mer.frames;
  if (!strcmp(key, "unmatched")) return (double)mer.unmatched;
  if (!strcmp(key, "mer")) return mer_db(mer.sig, mer.err);
  if (!strcmp(key, "mer_fit")) return mer_db(mer.sig, mer.fit_err);
  if (!strcmp(key, "mer_phase_fit")) return mer_db(mer.sig, mer.cfit_err);
  if (!strcmp(key, "phase_deg"))
    return mer.frames ? mer.phase_sum / (double)mer.frames * 180.0 / M_PI : 0.0;
  if (!strcmp(key, "mer_last_segment")) return mer_db(mer.seg_sig, mer.seg_err);
  if (!strcmp(key, "mer_worst_frame")) return mer.worst_db;
  fprintf(stderr, "rdm_dpi_mer_get: unknown key %s\n", key);
  exit(2);
}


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
  frame_cfg.ring1 = 0x2900;
  frame_cfg.ring2 = 0x4500;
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
  else if (!strcmp(key, "dc_re")) chan_cfg.dc_re = value;
  else if (!strcmp(key, "dc_im")) chan_cfg.dc_im = value;
  else if (!strcmp(key, "allpass")) chan_cfg.allpass = value;
  else if (!strcmp(key, "level")) chan_cfg.level = value;
  else if (!strcmp(key, "seed")) chan_cfg.seed = (uint64_t)value;
  else if (!strcmp(key, "echo_gain")) chan_cfg.echo_gain = value;
  else if (!strcmp(key, "echo_phase")) chan_cfg.echo_phase = value;
  else if (!strcmp(key, "echo_delay")) chan_cfg.echo_delay = value;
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
  else if (!strcmp(key, "ring1")) frame_cfg.ring1 = (int)value;
  else if (!strcmp(key, "ring2")) frame_cfg.ring2 = (int)value;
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
  memset(sb_frames_mod, 0, sizeof(sb_frames_mod));
  sb_pad_errors = 0;
  memset(&mer, 0, sizeof(mer));
  mer.last_number = -1;
  sb_beats = sb_symbols = sb_overflow = 0;
  te_count = 0;
  rdm_dm_reset();
}

void rdm_dpi_set_esn0(double esn0_db, int noise_en) { rdm_chan_set_esn0(esn0_db, noise_en); }

// frames built from now on take the frame settings as they are
void rdm_dpi_frame_apply(void) { rdm_chan_frame_cfg(&frame_cfg); }

void rdm_dpi_phase_step(long long frame, int position, double radians) {
  rdm_chan_phase_step(frame, position, radians);
}

int rdm_dpi_phase_step_done(void) { return rdm_chan_phase_step_done(); }

void rdm_dpi_fade(double gain) { rdm_chan_fade(gain); }
void rdm_dpi_level_set(double gain) { rdm_chan_level_set(gain); }

int rdm_dpi_level_step(long long sample, double db) { return rdm_chan_level_step(sample, db); }

void rdm_dpi_level_clear(void) { rdm_chan_level_clear(); }

double rdm_dpi_level_db(void) { return rdm_chan_level_db(); }

long long rdm_dpi_chan_saturations(void) { return rdm_chan_saturations(); }

long long rdm_dpi_frame_first_symbol(long long number) { return rdm_chan_frame_first_symbol(number); }

// channel symbol index of sample t, for lock points counted in symbols
double rdm_dpi_symbols_at(double t) {
  return (t - rdm_chan_symbol_time(0)) / rdm_chan_symbol_period();
}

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
static int expected_counts(const rdm_tx_frame_t *f, int a, int *counts) {
  int spacing = RDM_PILOT_SYMS * (f->pilot_code + 1);
  int pilots = f->pilot_en ? RDM_PILOT_SYMS * ((f->data_len - 1) / spacing) : 0;
  int n = 0, word = -1;
  for (int i = 0; i < f->data_len + pilots; i++) {
    int block = spacing + RDM_PILOT_SYMS;
    int is_data = !f->pilot_en || (i % block) < spacing;
    if (!is_data) continue;
    int w = (a + i) / 8;
    if (w != word) {
      word = w;
      counts[n++] = 0;
    }
    counts[n - 1]++;
  }
  return n;
}

static void sb_record(int kind, int64_t number) {
  sb_history[sb_closed % SB_HISTORY].kind = kind;
  sb_history[sb_closed % SB_HISTORY].number = number;
  sb_closed++;
}

static void sb_frame_done(int aborted) {
  int64_t structure_before = sb.structure_errors;
  // the transmitted frame nearest in llr signs, later than the last one matched
  int64_t best = -1;
  int best_errors = 1 << 30;
  const rdm_tx_frame_t *match = NULL;
  if (!aborted && !sb_overflow) {
    for (int64_t n = sb.last_number + 1; n < rdm_chan_tx_frames(); n++) {
      const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
      if (!f || f->data_len != sb_symbols) continue;
      int nb = rdm_mod_bits(f->modulation);
      int e = 0;
      for (int i = 0; i < sb_symbols; i++)
        for (int b = 0; b < nb; b++) e += (sb_llr[i][b] <= 0) != (f->bits[nb * i + b] != 0);
      if (e < best_errors) {
        best_errors = e;
        best = n;
        match = f;
      }
    }
  }

  if (aborted) {
    // A cut frame never carries more symbols than the data field of the frame it was cut from.
    // That frame is the one nearest in llr signs over the symbols before the cut (those with an
    // llr other than zero), and when none is near, the limit is the longest recent data field.
    const rdm_tx_frame_t *from = NULL;
    int64_t from_number = -1;
    int from_errors = 0, from_compared = 0, longest = 0;
    int64_t oldest = rdm_chan_tx_frames() - 256;
    if (oldest < sb.last_number + 1) oldest = sb.last_number + 1;
    for (int64_t n = oldest; n < rdm_chan_tx_frames(); n++) {
      const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
      if (!f) continue;
      if (f->data_len > longest) longest = f->data_len;
      int nb = rdm_mod_bits(f->modulation), e = 0, c = 0;
      for (int i = 0; i < sb_symbols && i < f->data_len; i++) {
        int live = 0;
        for (int b = 0; b < nb; b++) live |= sb_llr[i][b] != 0;
        if (!live) continue;
        c++;
        for (int b = 0; b < nb; b++) e += (sb_llr[i][b] <= 0) != (f->bits[nb * i + b] != 0);
      }
      if (c > 0 && e <= nb * c / 4 && (!from || (int64_t)e * from_compared < (int64_t)from_errors * c)) {
        from_number = n;
        from = f;
        from_errors = e;
        from_compared = c;
      }
    }
    int limit = from ? from->data_len : longest;
    if (sb_overflow || (limit > 0 && sb_symbols > limit)) {
      if (sb_verbose)
        fprintf(stderr, "scoreboard: aborted frame of %d symbols, its frame has a data field of %d\n",
                sb_symbols, limit);
      sb.abort_excess++;
      sb.structure_errors++;
    }

    // a cut frame is completed with zero beats to the whole frame's beat pattern, so its counts
    // fit the layout of a transmitted frame at one lane alignment
    int ok = 0;
    static int counts[RDM_DATA_MAX];
    for (int64_t n = rdm_chan_tx_frames() - 1; n >= 0 && n >= rdm_chan_tx_frames() - 256 && !ok; n--) {
      const rdm_tx_frame_t *f = rdm_chan_tx_frame(n);
      if (!f || f->data_len != sb_symbols || sb_overflow) continue;
      for (int a = 0; a < 8 && !ok; a++) {
        int beats = expected_counts(f, a, counts);
        ok = beats == sb_beats && !memcmp(counts, sb_counts, sizeof(int) * beats);
      }
    }
    if (!ok) {
      if (sb_verbose)
        fprintf(stderr, "scoreboard: aborted frame of %d beats and %d symbols fits no frame layout\n",
                sb_beats, sb_symbols);
      sb.abort_layout_errors++;
    }
    sb.aborted++;
    sb_record(SB_ABORTED, from_number);
  } else if (sb_overflow || !match) {
    if (sb_verbose)
      fprintf(stderr, "scoreboard: frame with %d data symbols fits no transmitted frame\n",
              sb_symbols);
    sb.structure_errors++;
    sb_record(SB_STRUCTURE, -1);
  } else {
    int nb = rdm_mod_bits(match->modulation);

    // beat pattern must match one lane alignment, and unused llr slots are zero
    int ok = 0;
    static int counts[RDM_DATA_MAX];
    for (int a = 0; a < 8 && !ok; a++) {
      int n = expected_counts(match, a, counts);
      ok = n == sb_beats && !memcmp(counts, sb_counts, sizeof(int) * n);
    }
    if (!ok) {
      if (sb_verbose) fprintf(stderr, "scoreboard: beat counts fit no lane alignment\n");
      sb.structure_errors++;
    }
    int pad = 0;
    for (int i = 0; i < sb_symbols; i++)
      for (int b = nb; b < RDM_BITS_MAX; b++) pad += sb_llr[i][b] != 0;
    if (pad) {
      if (sb_verbose) fprintf(stderr, "scoreboard: %d unused llr slots not zero\n", pad);
      sb_pad_errors += pad;
      sb.structure_errors++;
    }

    if (best_errors > nb * sb_symbols / 4) {
      if (sb_verbose)
        fprintf(stderr, "scoreboard: frame matches no transmitted frame (%d bit errors)\n",
                best_errors);
      sb.unmatched++;
      sb_unmatched_run++;
      sb_record(SB_UNMATCHED, best);
    } else {
      if (sb.last_number >= 0 && !sb_resync) sb.lost += best - sb.last_number - 1;
      sb_resync = 0;
      sb.last_number = best;
      sb.frames++;
      sb_frames_mod[match->modulation & 3]++;
      sb.bits += nb * sb_symbols;
      sb.bit_errors += best_errors;

      // each damaged symbol, and whether an ideal receiver got it wrong as well
      int data = 0;
      for (int pos = 0; pos < match->length && data < sb_symbols; pos++) {
        if (match->field[pos] != RDM_FLD_DATA) continue;
        int e = 0;
        for (int b = 0; b < nb; b++) e += (sb_llr[data][b] <= 0) != (match->bits[nb * data + b] != 0);
        if (e && match->chan_err[pos]) sb.channel_bit_errors += e;
        if (e && sb_verbose) {
          fprintf(stderr,
                  "scoreboard: frame %lld data symbol %d (channel symbol %lld), %d bit errors, %s by an ideal receiver, llrs",
                  (long long)best, data, (long long)(match->first_symbol + pos), e,
                  match->chan_err[pos] ? "also wrong" : "right");
          for (int b = 0; b < nb; b++)
            fprintf(stderr, " %d(%d)", sb_llr[data][b], match->bits[nb * data + b]);
          fprintf(stderr, "\n");
        }
        data++;
      }
      for (int i = 0; i < sb_symbols; i++)
        for (int b = 0; b < nb; b++) sb.zero_llrs += sb_llr[i][b] == 0;
      sb_record(sb.structure_errors != structure_before ? SB_STRUCTURE
                : best_errors                           ? SB_BIT_ERRORS
                                                        : SB_CLEAN,
                best);
    }
  }
  sb_beats = sb_symbols = sb_overflow = 0;
}

// frames closed at the port since the start, and the kind and frame number of closed frame i
long long rdm_dpi_sb_closed(void) { return sb_closed; }

int rdm_dpi_sb_closed_kind(long long i) {
  return i >= 0 && i < sb_closed && i >= sb_closed - SB_HISTORY ? sb_history[i % SB_HISTORY].kind
                                                                 : -1;
}

long long rdm_dpi_sb_closed_number(long long i) {
  return i >= 0 && i < sb_closed && i >= sb_closed - SB_HISTORY ? sb_history[i % SB_HISTORY].number
                                                                 : -1;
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
    for (int b = 0; b < RDM_BITS_MAX; b++) {
      int v = (int)get_signed(tdata, 30 * j + 6 * b, 6);
      if (sb_symbols < RDM_DATA_MAX) sb_llr[sb_symbols][b] = v;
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
  memset(sb_frames_mod, 0, sizeof(sb_frames_mod));
  sb_pad_errors = 0;
  sb.last_number = last;
}

// a new measurement window, frames missing before its first matched frame are not lost
void rdm_dpi_sb_restart(void) {
  rdm_dpi_sb_clear();
  sb_resync = 1;
}

long long rdm_dpi_sb_get(const char *key) {
  if (!strcmp(key, "frames")) return sb.frames;
  if (!strcmp(key, "aborted")) return sb.aborted;
  if (!strcmp(key, "lost")) return sb.lost;
  if (!strcmp(key, "last_number")) return sb.last_number;
  if (!strcmp(key, "bits")) return sb.bits;
  if (!strcmp(key, "bit_errors")) return sb.bit_errors;
  if (!strcmp(key, "channel_bit_errors")) return sb.channel_bit_errors;
  if (!strcmp(key, "zero_llrs")) return sb.zero_llrs;
  if (!strcmp(key, "structure_errors")) return sb.structure_errors;
  if (!strcmp(key, "unmatched")) return sb.unmatched;
  if (!strcmp(key, "unmatched_run")) return sb_unmatched_run;
  if (!strcmp(key, "abort_layout_errors")) return sb.abort_layout_errors;
  if (!strcmp(key, "abort_excess")) return sb.abort_excess;
  if (!strcmp(key, "open_beats")) return sb_beats;
  if (!strcmp(key, "pad_errors")) return sb_pad_errors;
  if (!strcmp(key, "frames_qpsk")) return sb_frames_mod[0];
  if (!strcmp(key, "frames_8psk")) return sb_frames_mod[1];
  if (!strcmp(key, "frames_16apsk")) return sb_frames_mod[2];
  if (!strcmp(key, "frames_32apsk")) return sb_frames_mod[3];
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

// On-time errors in symbol periods, taken modulo a period around their circular mean. The rms
// is against the true delay, so it holds the mean as well as the deviation about it.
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
  double variance = sq / te_count - mean * mean;
  double deviation = sqrt(variance > 0.0 ? variance : 0.0);
  double offset = te_offset + mean;
  if (!strcmp(key, "rms")) return sqrt(offset * offset + deviation * deviation);
  if (!strcmp(key, "deviation")) return deviation;
  if (!strcmp(key, "mean")) return offset;
  fprintf(stderr, "rdm_dpi_timing_get: unknown key %s\n", key);
  exit(2);
}

// transmitted point of a label at the 4096 scale, one rail
int rdm_dpi_mod_point(int modulation, int label, int ring1, int ring2, int rail) {
  rdm_cpx_t p = rdm_mod_point(modulation, label, ring1, ring2);
  return (int)lround(4096.0 * (rail ? p.im : p.re));
}

int rdm_dpi_cma_radius(int modulation, int ring1, int ring2) {
  return rdm_cma_radius(modulation, ring1, ring2);
}

// demapper model, one word staged symbol by symbol
static rdm_dm_sym_t dm_syms[8];
static rdm_dm_beat_t dm_beat;

void rdm_dpi_dm_reset(void) { rdm_dm_reset(); }

void rdm_dpi_dm_sym(int s, int re, int im, int field, int eof, int aborted, int frame_id,
                    int modulation) {
  rdm_dm_sym_t x = {re, im, field, eof, aborted, frame_id, modulation};
  dm_syms[s & 7] = x;
}

int rdm_dpi_dm_word(int beats, int mer_win, int nvar_override, int nvar, int ring1, int ring2,
                    int has_apsk) {
  rdm_dm_word(dm_syms, beats, mer_win, nvar_override, nvar, ring1, ring2, has_apsk, &dm_beat);
  return dm_beat.valid;
}

int rdm_dpi_dm_llr(int j, int b) { return dm_beat.llr[j & 7][b % RDM_BITS_MAX]; }

int rdm_dpi_dm_soft(int j, int rail) { return dm_beat.soft[j & 7][rail & 1]; }

int rdm_dpi_dm_get(const char *key) {
  if (!strcmp(key, "count")) return dm_beat.count;
  if (!strcmp(key, "first")) return dm_beat.first;
  if (!strcmp(key, "last")) return dm_beat.last;
  if (!strcmp(key, "aborted")) return dm_beat.aborted;
  if (!strcmp(key, "frame_id")) return dm_beat.frame_id;
  if (!strcmp(key, "beats")) return dm_beat.beats;
  if (!strcmp(key, "llr_sat")) return dm_beat.llr_sat;
  if (!strcmp(key, "mer_done")) return dm_beat.mer_done;
  if (!strcmp(key, "nvar_sat")) return dm_beat.nvar_sat;
  if (!strcmp(key, "mer_sig")) return (int)dm_beat.mer_sig;
  if (!strcmp(key, "mer_err")) return (int)dm_beat.mer_err;
  if (!strcmp(key, "nvar")) return dm_beat.nvar;
  if (!strcmp(key, "estimate")) return rdm_dm_estimate();
  fprintf(stderr, "rdm_dpi_dm_get: unknown key %s\n", key);
  exit(2);
}

// tag words of sym_tag_t, 13 bits a symbol, fields msb first: field 3, sof, eof, aborted,
// frame_id 4, bank, hdr_known, hdr_bit
static rdm_eq_tag_t unpack_tag(const svBitVecVal *v, int s) {
  uint32_t r = (uint32_t)get_bits(v, 13 * s, 13);
  rdm_eq_tag_t t = {(int)(r >> 10) & 7, (int)(r >> 9) & 1,  (int)(r >> 8) & 1,
                    (int)(r >> 7) & 1,  (int)(r >> 3) & 15, (int)(r >> 2) & 1,
                    (int)(r >> 1) & 1,  (int)r & 1};
  return t;
}

static uint32_t pack_tag(const rdm_eq_tag_t *t) {
  return ((uint32_t)t->field << 10) | ((uint32_t)t->sof << 9) | ((uint32_t)t->eof << 8) |
         ((uint32_t)t->aborted << 7) | ((uint32_t)t->frame_id << 3) | ((uint32_t)t->bank << 2) |
         ((uint32_t)t->hdr_known << 1) | (uint32_t)t->hdr_bit;
}

// frame fields of both banks, as the eq and track models take them
static void unpack_banks(int mod0, int mod1, int uw_len0, int uw_len1, long long uw0,
                         long long uw1, int modulation[2], int uw_len[2], uint64_t uw[2]) {
  modulation[0] = mod0;
  modulation[1] = mod1;
  uw_len[0] = uw_len0;
  uw_len[1] = uw_len1;
  uw[0] = (uint64_t)uw0;
  uw[1] = (uint64_t)uw1;
}

// one output word of 8 symbols and their tags, all zero when the model has none
static void put_word(int valid, int syms[8][2], const rdm_eq_tag_t tags[8], svBitVecVal *out_syms,
                     svBitVecVal *out_tags) {
  memset(out_syms, 0, 32);
  memset(out_tags, 0, 16);
  if (!valid) return;
  put_pts(out_syms, 8, syms);
  for (int s = 0; s < 8; s++) put_bits(out_tags, 13 * s, 13, pack_tag(&tags[s]));
}

static rdm_eq_out_t eq_out;

int rdm_dpi_eq(int rst_n, int valid, const svBitVecVal *pts, const svBitVecVal *tags, int beats,
               const svBitVecVal *cfg, int mod0, int mod1, int uw_len0, int uw_len1,
               long long uw0, long long uw1, int ring1, int ring2, int timing_lock,
               int frame_lock, int level_steady, int level_mark, long long mer_sig, long long mer_err,
               int mer_done,
               int dropout_start, int dropout_active, int loss_mark, int track_phase,
               svBitVecVal *out_syms,
               svBitVecVal *out_tags) {
  rdm_eq_in_t in;
  memset(&in, 0, sizeof(in));
  in.valid = valid;
  get_pts(pts, 16, in.pts);
  for (int s = 0; s < 8; s++) in.tags[s] = unpack_tag(tags, s);
  in.beats = beats;
  // eq_cfg_t, msb first: mode 2, freeze, restart, cma_shift 4, dd_shift 4, mer_shift 6,
  // cma_radius 16, tap_sel 4
  in.tap_sel = (int)get_bits(cfg, 0, 4);
  in.cma_radius = (int)get_bits(cfg, 4, 16);
  in.mer_shift = (int)get_bits(cfg, 20, 6);
  in.dd_shift = (int)get_bits(cfg, 26, 4);
  in.cma_shift = (int)get_bits(cfg, 30, 4);
  in.restart = (int)get_bits(cfg, 34, 1);
  in.freeze = (int)get_bits(cfg, 35, 1);
  in.mode = (int)get_bits(cfg, 36, 2);
  unpack_banks(mod0, mod1, uw_len0, uw_len1, uw0, uw1, in.modulation, in.uw_len, in.uw);
  in.ring1 = ring1;
  in.ring2 = ring2;
  in.timing_lock = timing_lock;
  in.frame_lock = frame_lock;
  in.level_steady = level_steady;
  in.level_mark = level_mark;
  in.mer_sig = (uint32_t)mer_sig;
  in.mer_err = (uint32_t)mer_err;
  in.mer_done = mer_done;
  in.dropout_start = dropout_start;
  in.dropout_active = dropout_active;
  in.loss_mark = loss_mark;
  in.track_phase = track_phase;
  int v = rdm_eq_clock(rst_n, &in, &eq_out);
  put_word(v, eq_out.syms, eq_out.tags, out_syms, out_tags);
  return v;
}

// tracking section model over dpi, track_cfg_t msb first: enable, hold, kp_shift 5,
// ki_shift 5, slip_limit 16
static rdm_track_out_t track_out;

int rdm_dpi_track(int rst_n, int valid, const svBitVecVal *syms, const svBitVecVal *tags,
                  int beats, const svBitVecVal *cfg, int mod0, int mod1, int uw_len0,
                  int uw_len1, long long uw0, long long uw1, int ring1, int ring2, int has_apsk,
                  int dropout_start, int dropout_active, svBitVecVal *out_syms,
                  svBitVecVal *out_tags) {
  rdm_track_in_t in;
  memset(&in, 0, sizeof(in));
  in.valid = valid;
  get_pts(syms, 8, in.syms);
  for (int s = 0; s < 8; s++) in.tags[s] = unpack_tag(tags, s);
  in.beats = beats;
  in.slip_limit = (int)get_bits(cfg, 0, 16);
  in.ki_shift = (int)get_bits(cfg, 16, 5);
  in.kp_shift = (int)get_bits(cfg, 21, 5);
  in.hold = (int)get_bits(cfg, 26, 1);
  in.enable = (int)get_bits(cfg, 27, 1);
  unpack_banks(mod0, mod1, uw_len0, uw_len1, uw0, uw1, in.modulation, in.uw_len, in.uw);
  in.ring1 = ring1;
  in.ring2 = ring2;
  in.has_apsk = has_apsk;
  in.dropout_start = dropout_start;
  in.dropout_active = dropout_active;
  int v = rdm_track_clock(rst_n, &in, &track_out);
  put_word(v, track_out.syms, track_out.tags, out_syms, out_tags);
  return v;
}

// carrier feedforward model over dpi, the step as ictl_cfg.step (top 18 of 34 bits used)
int rdm_dpi_ff(int rst_n, int valid, const svBitVecVal *pts, int word_pts, int freq,
               long long step, const svBitVecVal *tags, int beats, const long long *banks,
               int ff_enable, int amp_enable, int amp_target, int interp_en, int slip_en,
               int slip_limit) {
  int p[16][2];
  rdm_eq_tag_t t[8];
  get_pts(pts, word_pts, p);
  for (int s = 0; s < 8; s++) t[s] = unpack_tag(tags, s);
  return rdm_ff_clock(rst_n, valid, p, word_pts, (uint32_t)freq, (uint32_t)((uint64_t)step >> 16),
                      t, beats, banks, ff_enable, amp_enable, amp_target, interp_en, slip_en,
                      slip_limit);
}

// the oldest model output word, points of the gateway's 16 or the telemetry's 8
static struct {
  int beats, ref_miss, rot_sat;
  long long due;
} ff_last;

int rdm_dpi_ff_pop(svBitVecVal *pts, svBitVecVal *tags) {
  int p[16][2];
  rdm_eq_tag_t t[8];
  memset(pts, 0, 64);
  memset(tags, 0, 16);
  if (!rdm_ff_pop(p, t, &ff_last.beats, &ff_last.ref_miss, &ff_last.rot_sat, &ff_last.due))
    return 0;
  put_pts(pts, 16, p);
  for (int s = 0; s < 8; s++) put_bits(tags, 13 * s, 13, pack_tag(&t[s]));
  return 1;
}

long long rdm_dpi_ff_get(const char *key) {
  if (!strcmp(key, "beats")) return ff_last.beats;
  if (!strcmp(key, "ref_miss")) return ff_last.ref_miss;
  if (!strcmp(key, "rot_sat")) return ff_last.rot_sat;
  if (!strcmp(key, "due")) return ff_last.due;
  return rdm_ff_get(key);
}

int rdm_dpi_track_get(const char *key) {
  if (!strcmp(key, "beats")) return track_out.beats;
  if (!strcmp(key, "phase")) return track_out.phase;
  if (!strcmp(key, "freq")) return track_out.freq;
  if (!strcmp(key, "uw_error")) return track_out.uw_error;
  if (!strcmp(key, "slip")) return track_out.slip;
  if (!strcmp(key, "slip_abort")) return track_out.slip_abort;
  if (!strcmp(key, "int_sat")) return track_out.int_sat;
  fprintf(stderr, "rdm_dpi_track_get: unknown key %s\n", key);
  exit(2);
}

int rdm_dpi_eq_get(const char *key) {
  if (!strcmp(key, "beats")) return eq_out.beats;
  if (!strcmp(key, "dd")) return eq_out.dd;
  if (!strcmp(key, "adapting")) return eq_out.adapting;
  if (!strcmp(key, "frozen")) return eq_out.frozen;
  if (!strcmp(key, "tap_re")) return eq_out.tap[0];
  if (!strcmp(key, "tap_im")) return eq_out.tap[1];
  if (!strcmp(key, "restart")) return eq_out.restart;
  if (!strcmp(key, "uw_restart")) return eq_out.uw_restart;
  if (!strcmp(key, "tap_sat")) return eq_out.tap_sat;
  if (!strcmp(key, "acc_sat")) return eq_out.acc_sat;
  fprintf(stderr, "rdm_dpi_eq_get: unknown key %s\n", key);
  exit(2);
}

// frame synchronizer model over dpi; sync_cfg_t msb first: search_thresh 16, check_thresh 16,
// miss_limit 4; banks hold uw_len, uw, data_len, pilot_en, pilot_code and modulation of bank 0
// and then of bank 1; vals returns valid, freq, flush, beats, out_sym, next_valid, next_sym,
// frame_len, arm, arm_sym, state, lock, last_header, frame_id, the 9 event pulses, w_hat, and
// the sliced header codeword with its valid, the step, and the loss and dropout marks of the
// output word
int rdm_dpi_sync(int inst, int rst_n, const svBitVecVal *cfg, const long long *banks, int bank,
                 int dropout_start, int dropout_active, int cut, int arm_hold, int timing_lock,
                 int valid,
                 const svBitVecVal *pts, int word_pts, int flush, int freq, long long step,
                 svBitVecVal *out_pts, svBitVecVal *out_tags, long long *vals) {
  rdm_sync_in_t in;
  rdm_sync_out_t out;
  memset(&in, 0, sizeof(in));
  in.rst_n = rst_n;
  in.miss_limit = (int)get_bits(cfg, 0, 4);
  in.check_thresh = (int)get_bits(cfg, 4, 16);
  in.search_thresh = (int)get_bits(cfg, 20, 16);
  for (int k = 0; k < 2; k++) {
    in.bank_cfg[k].uw_len = (int)banks[6 * k];
    in.bank_cfg[k].uw = (uint64_t)banks[6 * k + 1];
    in.bank_cfg[k].data_len = (int)banks[6 * k + 2];
    in.bank_cfg[k].pilot_en = (int)banks[6 * k + 3];
    in.bank_cfg[k].pilot_code = (int)banks[6 * k + 4];
    in.bank_cfg[k].modulation = (int)banks[6 * k + 5];
  }
  in.bank = bank;
  in.dropout_start = dropout_start;
  in.dropout_active = dropout_active;
  in.cut = cut;
  in.arm_hold = arm_hold;
  in.timing_lock = timing_lock;
  in.valid = valid;
  in.word_pts = word_pts;
  get_pts(pts, word_pts, in.pts);
  in.flush = flush;
  in.freq = (uint32_t)freq;
  in.step = (uint64_t)step;
  rdm_sync_clock(inst, &in, &out);
  memset(out_pts, 0, 64);
  memset(out_tags, 0, 16);
  put_pts(out_pts, word_pts, out.pts);
  for (int s = 0; s < 8; s++) put_bits(out_tags, 13 * s, 13, pack_tag(&out.tags[s]));
  long long v[14] = {out.valid,      out.freq,       out.flush,     out.beats, out.out_sym,
                     out.next_valid, out.next_sym,   out.frame_len, out.arm,   out.arm_sym,
                     out.state,      out.lock,       out.last_header, out.frame_id};
  for (int i = 0; i < 14; i++) vals[i] = v[i];
  for (int e = 0; e < RDM_SYNC_EVENTS; e++) vals[14 + e] = out.evt[e];
  vals[23] = out.w_hat;
  vals[24] = out.hdr_valid;
  vals[25] = out.hdr_code;
  vals[26] = (long long)out.step;
  vals[27] = out.loss_mark;
  vals[28] = out.cut_mark;
  return out.valid;
}

long long rdm_dpi_sync_get(int inst, const char *key) { return rdm_sync_get(inst, key); }

#ifdef __cplusplus
}
#endif
