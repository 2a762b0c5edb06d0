#ifndef RDM_SVBITS_H
#define RDM_SVBITS_H

#include <stdint.h>

#include "svdpi.h"

// packed-vector access, bit 0 is the lsb of word 0
static inline uint64_t get_bits(const svBitVecVal *v, int lsb, int width) {
  uint64_t r = 0;
  for (int i = 0; i < width; i++) r |= (uint64_t)((v[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
  return r;
}

static inline int64_t get_signed(const svBitVecVal *v, int lsb, int width) {
  uint64_t r = get_bits(v, lsb, width);
  if (width < 64 && ((r >> (width - 1)) & 1)) r |= ~0ull << width;
  return (int64_t)r;
}

static inline void put_bits(svBitVecVal *v, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((value >> i) & 1)
      v[b / 32] |= 1u << (b % 32);
    else
      v[b / 32] &= ~(1u << (b % 32));
  }
}

// cplx_t vectors, lane l at [24l +: 24] with re above im
static inline void get_vec(const svBitVecVal *v, int lanes, int x[][2]) {
  for (int l = 0; l < lanes; l++) {
    x[l][0] = (int)get_signed(v, 24 * l + 12, 12);
    x[l][1] = (int)get_signed(v, 24 * l, 12);
  }
}

static inline void put_vec(svBitVecVal *v, int lanes, int x[][2]) {
  for (int l = 0; l < lanes; l++) {
    put_bits(v, 24 * l + 12, 12, (uint64_t)(int64_t)x[l][0]);
    put_bits(v, 24 * l, 12, (uint64_t)(int64_t)x[l][1]);
  }
}

// sym_t points, element j at [32j +: 32] with re above im
static inline void get_pts(const svBitVecVal *v, int count, int p[][2]) {
  for (int j = 0; j < count; j++) {
    p[j][0] = (int)get_signed(v, 32 * j + 16, 16);
    p[j][1] = (int)get_signed(v, 32 * j, 16);
  }
}

static inline void put_pts(svBitVecVal *v, int count, int p[][2]) {
  for (int j = 0; j < count; j++) {
    put_bits(v, 32 * j + 16, 16, (uint64_t)(int64_t)p[j][0]);
    put_bits(v, 32 * j, 16, (uint64_t)(int64_t)p[j][1]);
  }
}

#endif
