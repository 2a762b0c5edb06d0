#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"

// golay minimum distance and round trip
static int check_golay(void) {
  int fails = 0;
  for (int m = 1; m < 4096; m++) {
    if (__builtin_popcount(rdm_golay_encode(m)) < 8) fails++;
    uint32_t word = rdm_golay_encode(m) ^ 0x000103u;
    int info = -1;
    if (rdm_golay_decode(word, &info) != 3 || info != m) fails++;
  }
  printf("golay: %d failures\n", fails);
  return fails;
}

static void run(double esn0, int64_t symbols, double bnt, double ppm, rdm_frx_result_t *r) {
  rdm_chan_cfg_t c;
  rdm_frame_cfg_t f = {32, 0x1ACFFC1D5A3C96E1ull, 2000, 1, 31, RDM_MOD_QPSK, 5};
  rdm_chan_defaults(&c);
  c.sps = 2.4;
  c.rolloff = 0.2;
  c.ppm = ppm;
  c.esn0_db = esn0;
  c.noise_en = 1;
  c.phase = 0.3;
  rdm_chan_init(&c, &f);
  rdm_frx_cfg_t x = {2.4, 0.2, 49, bnt, 2.0, c.level, 20000};
  rdm_frx_init(&x);
  int64_t samples = (int64_t)((symbols + x.skip) * 2.4);
  for (int64_t n = 0; n < samples; n++) {
    int re, im;
    rdm_chan_next(NULL, &re, &im);
    rdm_frx_sample(re, im);
  }
  rdm_frx_result(r);
}

int main(int argc, char **argv) {
  int fails = check_golay();
  int64_t symbols = argc > 1 ? atoll(argv[1]) : 200000;
  rdm_frx_result_t r;

  run(20.0, symbols, 1e-3, 200.0, &r);
  printf("timing at 20 dB, 200 ppm: mean %.5f T, rms %.5f T over %lld symbols\n", r.timing_mean,
         r.timing_rms, (long long)r.timing_count);
  if (r.timing_rms > 0.01) fails++;

  for (int db = 1; db <= 8; db++) {
    run(db, symbols, 1e-3, 0.0, &r);
    double ber = (double)r.bit_errors / r.bits;
    double loss = db - rdm_qpsk_esn0_for_ber(ber);
    printf("es/n0 %d dB: ber %.4e theory %.4e loss %.3f dB\n", db, ber, rdm_qpsk_ber(db), loss);
    if (loss > 0.2 || loss < -0.2) fails++;
  }
  printf("%s\n", fails ? "model check failed" : "model check passed");
  return fails != 0;
}
