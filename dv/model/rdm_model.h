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
#define RDM_TX_FRAMES 64

typedef struct {
  int uw_len;
  uint64_t uw;
  int data_len;
  int pilot_en;
  int pilot_code;
  int modulation;
  uint64_t seed;
} rdm_frame_cfg_t;

// one transmitted frame
typedef struct {
  int64_t number;
  int64_t first_symbol;
  int length;
  int data_len;
  int header;
  uint32_t codeword;
  uint8_t field[RDM_FRAME_MAX];
  rdm_cpx_t sym[RDM_FRAME_MAX];
  uint8_t bits[2 * RDM_DATA_MAX];
} rdm_tx_frame_t;

uint32_t rdm_golay_encode(int info);
int rdm_golay_decode(uint32_t word, int *info);
int rdm_frame_header(const rdm_frame_cfg_t *cfg);
int rdm_frame_pilot_count(const rdm_frame_cfg_t *cfg);
int rdm_frame_length(const rdm_frame_cfg_t *cfg);
void rdm_frame_build(const rdm_frame_cfg_t *cfg, rdm_rng_t *rng, rdm_tx_frame_t *frame);
rdm_cpx_t rdm_bpsk_point(int bit, int64_t k);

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
  double allpass;
  double level;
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
double rdm_chan_carrier_phase(double t);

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
void rdm_frx_sample(int re, int im);
typedef struct {
  int64_t symbols;
  int64_t timing_count;
  double timing_mean;
  double timing_rms;
  int64_t bits;
  int64_t bit_errors;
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
} rdm_dm_sym_t;

typedef struct {
  int valid;
  int llr[8][5];
  int soft[8][2];
  int count;
  int first;
  int last;
  int aborted;
  int frame_id;
  int beats;
  int llr_sat;
  int mer_done;
  uint32_t mer_sig;
  uint32_t mer_err;
  int nvar;
} rdm_dm_beat_t;

void rdm_dm_reset(void);
void rdm_dm_word(const rdm_dm_sym_t *syms, int beats, int mer_win, int nvar_override, int nvar,
                 rdm_dm_beat_t *beat);

// theory
double rdm_qfunc(double x);
double rdm_qpsk_ber(double esn0_db);
double rdm_qpsk_esn0_for_ber(double ber);

#endif
