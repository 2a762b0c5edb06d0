#ifndef RDM_MODEL_H
#define RDM_MODEL_H

#include <stdint.h>

typedef struct {
  double re;
  double im;
} rdm_cpx_t;

// random numbers
typedef struct {
  uint64_t s[4];
} rdm_rng_t;

void rdm_rng_seed(rdm_rng_t *rng, uint64_t seed);
uint64_t rdm_rng_next(rdm_rng_t *rng);
double rdm_rng_uniform(rdm_rng_t *rng);
double rdm_rng_gauss(rdm_rng_t *rng);

// frame fields
enum {
  RDM_FLD_NONE = 0,
  RDM_FLD_UW = 1,
  RDM_FLD_HDR = 2,
  RDM_FLD_DATA = 3,
  RDM_FLD_PILOT = 4,
  RDM_FLD_DROP = 5
};

enum { RDM_MOD_QPSK = 0, RDM_MOD_8PSK = 1, RDM_MOD_16APSK = 2, RDM_MOD_32APSK = 3 };

#define RDM_HDR_BITS 12
#define RDM_HDR_SYMS 96
#define RDM_PILOT_SYMS 32
#define RDM_DATA_MAX 2048
#define RDM_UW_MAX 64
#define RDM_FRAME_MAX (RDM_UW_MAX + RDM_HDR_SYMS + RDM_DATA_MAX + 64 * RDM_PILOT_SYMS)
#define RDM_TX_FRAMES 1024

#define RDM_BITS_MAX 5

typedef struct {
  int uw_len;
  uint64_t uw;
  int data_len;
  int pilot_en;
  int pilot_code;
  int modulation;
  int ring1;
  int ring2;
  uint64_t seed;
} rdm_frame_cfg_t;

// one transmitted frame
typedef struct {
  int64_t number;
  int64_t first_symbol;
  int length;
  int data_len;
  int pilot_en;
  int pilot_code;
  int modulation;
  int header;
  uint32_t codeword;
  uint8_t field[RDM_FRAME_MAX];
  rdm_cpx_t sym[RDM_FRAME_MAX];
  uint8_t bits[RDM_BITS_MAX * RDM_DATA_MAX];
  // 1 where an ideal matched filter at the true instant decides another point from the noise
  uint8_t chan_err[RDM_FRAME_MAX];
} rdm_tx_frame_t;

uint32_t rdm_golay_encode(int info);
int rdm_golay_decode(uint32_t word, int *info);
int rdm_frame_header(const rdm_frame_cfg_t *cfg);
int rdm_frame_pilot_count(const rdm_frame_cfg_t *cfg);
int rdm_frame_length(const rdm_frame_cfg_t *cfg);
void rdm_frame_build(const rdm_frame_cfg_t *cfg, rdm_rng_t *rng, rdm_tx_frame_t *frame);
rdm_cpx_t rdm_bpsk_point(int bit, int64_t k);
rdm_cpx_t rdm_pilot_point(int i);
int rdm_mod_bits(int modulation);
// ring ratios as DEMAP_RING holds them, unsigned uq4.12
rdm_cpx_t rdm_mod_point(int modulation, int label, int ring1, int ring2);

// channel
typedef struct {
  double sps;
  double rolloff;
  double ppm;
  double delay;
  double cfo;
  double cfo_rate;
  double phase;
  double esn0_db;
  int noise_en;
  double iq_gain_db;
  double iq_phase_deg;
  // converter offset in output LSBs
  double dc_re;
  double dc_im;
  double allpass;
  double level;
  double echo_gain;
  double echo_phase;
  double echo_delay;
  uint64_t seed;
} rdm_chan_cfg_t;

void rdm_chan_defaults(rdm_chan_cfg_t *cfg);
void rdm_chan_init(const rdm_chan_cfg_t *chan, const rdm_frame_cfg_t *frame);
void rdm_chan_frame_cfg(const rdm_frame_cfg_t *frame);
void rdm_chan_set_esn0(double esn0_db, int noise_en);
void rdm_chan_next(rdm_cpx_t *clean, int *re, int *im);
double rdm_chan_symbol_time(int64_t k);
double rdm_chan_symbol_period(void);
int64_t rdm_chan_saturations(void);
int64_t rdm_chan_samples(void);
const rdm_tx_frame_t *rdm_chan_tx_frame(int64_t number);
int64_t rdm_chan_tx_frames(void);
double rdm_rrc(double u, double rolloff);
int rdm_chan_symbol_info(int64_t k, int *field, int *bit0, int *bit1);
int64_t rdm_chan_symbol_errors(void);
double rdm_chan_carrier_phase(double t);
void rdm_chan_phase_step(int64_t frame, int position, double radians);
int rdm_chan_phase_step_done(void);
void rdm_chan_fade(double gain);
int rdm_chan_level_step(int64_t sample, double db);
void rdm_chan_level_clear(void);
double rdm_chan_level_db(void);
void rdm_chan_level_set(double gain);
int64_t rdm_chan_frame_first_symbol(int64_t number);
const rdm_cpx_t *rdm_chan_symbol(int64_t k, int *field);

// floating-point receiver
typedef struct {
  double sps;
  double rolloff;
  int taps;
  double bnt;
  double zeta;
  double level;
  int64_t skip;
} rdm_frx_cfg_t;

void rdm_frx_init(const rdm_frx_cfg_t *cfg);
void rdm_frx_mfilt(int taps, double sps, double rolloff, double *h);
void rdm_frx_sample(int re, int im);
typedef struct {
  int64_t symbols;
  int64_t timing_count;
  double timing_mean;
  double timing_rms;
  int64_t bits;
  int64_t bit_errors;
  double mer_sig;
  double mer_err;
} rdm_frx_result_t;

void rdm_frx_result(rdm_frx_result_t *result);
void rdm_frx_clear(void);

// demapper
typedef struct {
  int re;
  int im;
  int field;
  int eof;
  int aborted;
  int frame_id;
  int modulation;
} rdm_dm_sym_t;

typedef struct {
  int valid;
  int llr[8][RDM_BITS_MAX];
  int soft[8][2];
  int count;
  int first;
  int last;
  int aborted;
  int frame_id;
  int beats;
  int llr_sat;
  int mer_done;
  int nvar_sat;
  uint32_t mer_sig;
  uint32_t mer_err;
  int nvar;
} rdm_dm_beat_t;

void rdm_dm_reset(void);
int rdm_dm_estimate(void);
void rdm_dm_word(const rdm_dm_sym_t *syms, int beats, int mer_win, int nvar_override, int nvar,
                 int ring1, int ring2, int has_apsk, rdm_dm_beat_t *beat);
void rdm_radii(int modulation, int ring1, int ring2, int *r1, int *r2, int *r3);
int rdm_point_table(int modulation, int ring1, int ring2, int px[8], int py[8]);
int rdm_cma_radius(int modulation, int ring1, int ring2);
void rdm_slice(int modulation, int ring1, int ring2, int has_apsk, int re, int im, int *dr,
               int *di);

// equalizer, one call per clock
typedef struct {
  int field, sof, eof, aborted, frame_id, bank, hdr_known, hdr_bit;
} rdm_eq_tag_t;

typedef struct {
  int valid;
  int pts[16][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int track_phase;
  int timing_lock, frame_lock, level_steady, level_mark;
  uint32_t mer_sig, mer_err;
  int mer_done;
  int dropout_start, dropout_active, loss_mark;
  int mode, freeze, restart, cma_shift, dd_shift, mer_shift, cma_radius, tap_sel;
  int modulation[2], uw_len[2];
  uint64_t uw[2];
  int ring1, ring2;
} rdm_eq_in_t;

typedef struct {
  int valid;
  int syms[8][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int dd, adapting, frozen;
  int tap[2];
  int restart, uw_restart, tap_sat, acc_sat;
} rdm_eq_out_t;

void rdm_eq_reset(void);
int rdm_eq_clock(int rst_n, const rdm_eq_in_t *in, rdm_eq_out_t *out);

// carrier tracking section, one call per clock
typedef struct {
  int valid;
  int syms[8][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int enable, hold, kp_shift, ki_shift, slip_limit;
  int modulation[2], uw_len[2];
  uint64_t uw[2];
  int ring1, ring2, has_apsk;
  int dropout_start, dropout_active;
} rdm_track_in_t;

typedef struct {
  int valid;
  int syms[8][2];
  rdm_eq_tag_t tags[8];
  int beats;
  int phase, freq, uw_error;
  int slip, slip_abort, int_sat;
} rdm_track_out_t;

void rdm_track_reset(void);

// carrier feedforward section, one call per clock; banks holds uw_len, uw, data_len,
// pilot_en and pilot_code of bank 0 and then of bank 1
int rdm_ff_clock(int rst_n, int valid, const int pts[][2], int word_pts, uint32_t freq,
                 uint32_t step, const rdm_eq_tag_t *tags, int beats, const long long *banks,
                 int ff_enable, int amp_enable, int amp_target, int interp_en, int slip_en,
                 int slip_limit);
int rdm_ff_pop(int pts[16][2], rdm_eq_tag_t tags[8], int *beats, int *ref_miss, int *rot_sat,
               long long *due);
long long rdm_ff_get(const char *key);
int rdm_track_clock(int rst_n, const rdm_track_in_t *in, rdm_track_out_t *out);

// frame synchronizer, one call per clock; the outputs are those registered at this clock
enum {
  RDM_SYNC_FRAME_OK,
  RDM_SYNC_UW_MISS,
  RDM_SYNC_SLIP,
  RDM_SYNC_SLIP_DROP,
  RDM_SYNC_HDR_FAIL,
  RDM_SYNC_HDR_MISMATCH,
  RDM_SYNC_LOCK_GAIN,
  RDM_SYNC_LOCK_LOSS,
  RDM_SYNC_CUT,
  RDM_SYNC_EVENTS
};

typedef struct {
  int uw_len;
  uint64_t uw;
  int data_len;
  int pilot_en;
  int pilot_code;
  int modulation;
} rdm_sync_bank_t;

typedef struct {
  int rst_n;
  int search_thresh, check_thresh, miss_limit;
  rdm_sync_bank_t bank_cfg[2];
  int bank;
  int dropout_start, dropout_active, cut, arm_hold;
  int timing_lock;
  int valid;
  int word_pts;
  int pts[16][2];
  int flush;
  uint32_t freq;
  uint64_t step;
} rdm_sync_in_t;

typedef struct {
  int valid;
  int pts[16][2];
  uint32_t freq;
  uint64_t step;
  int flush;
  rdm_eq_tag_t tags[8];
  int beats;
  uint32_t out_sym;
  int next_valid;
  uint32_t next_sym;
  int frame_len;
  int arm;
  uint32_t arm_sym;
  int state, lock, last_header, frame_id;
  int evt[RDM_SYNC_EVENTS];
  int w_hat, hdr_valid;
  uint32_t hdr_code;
  int loss_mark, cut_mark;
} rdm_sync_out_t;

void rdm_sync_clock(int inst, const rdm_sync_in_t *in, rdm_sync_out_t *out);
long long rdm_sync_get(int inst, const char *key);

// theory
double rdm_qfunc(double x);
double rdm_qpsk_ber(double esn0_db);
double rdm_qpsk_esn0_for_ber(double ber);

#endif
