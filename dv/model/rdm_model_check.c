#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rdm_model.h"
// after the model header, whose enums share names with the register header's constants
#include "../../sw/rdm_regs.h"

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

// every pilot block is zero-mean with eight of each point
static int check_pilots(void) {
  int fails = 0, seen[4] = {0, 0, 0, 0};
  double re = 0.0, im = 0.0;
  for (int i = 0; i < RDM_PILOT_SYMS; i++) {
    rdm_cpx_t p = rdm_pilot_point(i);
    re += p.re;
    im += p.im;
    seen[(p.re < 0) * 2 + (p.im < 0)]++;
  }
  for (int q = 0; q < 4; q++) fails += seen[q] != 8;
  fails += fabs(re) > 1e-12 || fabs(im) > 1e-12;
  printf("pilots: %d failures\n", fails);
  return fails;
}

// the least-squares matched filter of the floating-point receiver against the scipy sets
static int check_mfilt(const char *root) {
  static const int percent[] = {5, 10, 15, 20, 25, 30, 35};
  int fails = 0, worst = 0;
  for (unsigned r = 0; r < sizeof(percent) / sizeof(percent[0]); r++) {
    char path[1024], line[256];
    double h[49];
    snprintf(path, sizeof(path), "%s/dv/tests/cases/mfilt_rrc_r%02d_sps2p4.txt", root, percent[r]);
    FILE *fp = fopen(path, "r");
    if (!fp) {
      printf("matched filter: %s missing\n", path);
      fails++;
      continue;
    }
    rdm_frx_mfilt(49, 2.4, percent[r] / 100.0, h);
    int k = 0;
    while (k < 25 && fgets(line, sizeof(line), fp)) {
      if (line[0] == '#') continue;
      int v = (int)(int16_t)strtol(line, NULL, 16);
      int d = abs(v - (int)floor(h[k] * 32768.0 + 0.5));
      if (d > worst) worst = d;
      if (d > 1) fails++;
      // the register map refuses a coefficient outside its tap's range
      if (v < RDM_MFILT_COEF_MIN(k) || v > RDM_MFILT_COEF_MAX(k)) {
        printf("matched filter: %s coef[%d] = %d outside %u bits\n", path, k, v,
               RDM_MFILT_COEF_WIDTH(k));
        fails++;
      }
      k++;
    }
    fclose(fp);
    if (k != 25) fails++;
  }
  printf("matched filter sets against the model's design and the tap ranges: largest difference "
         "%d lsb, %d failures\n",
         worst, fails);
  return fails;
}

// constellations: energy at the reset ratios, labels of the transmitted points and llr signs
static int check_constellations(void) {
  int fails = 0;
  // reset ratios and the ends of the usual apsk ratio ranges (2.57 to 3.15 for 16apsk,
  // 2.53 and 4.30 to 2.84 and 5.27 for 32apsk)
  static const int ratios[5][2] = {
      {0x2900, 0x4500}, {0x291F, 0x4500}, {0x3266, 0x4500}, {0x287B, 0x44CD}, {0x2D71, 0x5452}};
  for (int m = 0; m < 4; m++) {
    int nb = rdm_mod_bits(m);
    for (int r = 0; r < 5; r++) {
      double energy = 0.0;
      for (int label = 0; label < (1 << nb); label++) {
        rdm_cpx_t p = rdm_mod_point(m, label, ratios[r][0], ratios[r][1]);
        energy += p.re * p.re + p.im * p.im;
        rdm_dm_sym_t sym = {(int)lround(p.re * 4096), (int)lround(p.im * 4096), RDM_FLD_DATA, 0,
                            0, 0, m};
        rdm_dm_sym_t word[8];
        for (int s = 0; s < 8; s++) word[s] = sym;
        rdm_dm_beat_t beat;
        rdm_dm_reset();
        rdm_dm_word(word, 0, 10, 1, 1024, ratios[r][0], ratios[r][1], 1, &beat);
        for (int b = 0; b < nb; b++) {
          int bit = (label >> (nb - 1 - b)) & 1;
          if ((beat.llr[0][b] <= 0) != bit) fails++;
        }
        int dr, di;
        rdm_slice(m, ratios[r][0], ratios[r][1], 1, sym.re, sym.im, &dr, &di);
        if (abs(dr - sym.re) > 1 || abs(di - sym.im) > 1) fails++;
      }
      energy /= 1 << nb;
      if (r == 0 && fabs(energy - 1.0) > 0.01) {
        printf("modulation %d: mean energy %.4f at the reset ratios\n", m, energy);
        fails++;
      }
    }
  }
  printf("constellations: %d failures\n", fails);
  return fails;
}

static void run(double esn0, int64_t symbols, double bnt, double ppm, rdm_frx_result_t *r) {
  rdm_chan_cfg_t c;
  rdm_frame_cfg_t f = {.uw_len = 32,
                       .uw = 0x1ACFFC1D5A3C96E1ull,
                       .data_len = 2000,
                       .pilot_en = 1,
                       .pilot_code = 31,
                       .modulation = RDM_MOD_QPSK,
                       .seed = 5};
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
  fails += check_pilots();
  fails += check_constellations();
  fails += check_mfilt(argc > 2 ? argv[2] : ".");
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
