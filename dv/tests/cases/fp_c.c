/* fp_c.c: self-checking C program in single precision, compiled for RV32F: a 4x4 matrix product,
 * a dot product, a polynomial by Horner's rule, a Newton iteration for square roots, float
 * sorting by compares, integer conversions both ways and sums of small fractions. The operands
 * are small integers and powers of two, so every result is exact and known from the arithmetic
 * itself (integer reference code computes the expected values); the reference model checks
 * every instruction bit-exactly beside. Exit code 0 = pass, else the number of the failed check.
 * Only with the FP unit (ftl). */
#include "ib_tb_io.h"

static float ma[4][4];
static float mb[4][4];
static float mc[4][4];
static int ia[4][4];
static int ib[4][4];
static float keys[32];

static uint32_t seed = 2024u;
static uint32_t rnd(void) {
  seed ^= seed << 13;
  seed ^= seed >> 17;
  seed ^= seed << 5;
  return seed;
}

/* fsqrt.s through the instruction (the library call is not linked) */
static float fsqrt(float x) {
  float r;
  __asm__ volatile("fsqrt.s %0, %1" : "=f"(r) : "f"(x));
  return r;
}

static uint32_t bits(float f) {
  uint32_t u;
  __builtin_memcpy(&u, &f, 4);
  return u;
}

int main(void) {
  /* The FP state on (crt0 leaves mstatus.FS as reset) */
  TB_CSR_WRITE(mstatus, TB_CSR_READ(mstatus) | 0x2000u);

  /* 1: matrix product of small integers, against integer arithmetic */
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      ia[i][j] = (int)(rnd() % 17u) - 8;
      ib[i][j] = (int)(rnd() % 13u) - 6;
      ma[i][j] = (float)ia[i][j];
      mb[i][j] = (float)ib[i][j];
    }
  }
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      float s = 0.0f;
      for (int k = 0; k < 4; k++) s += ma[i][k] * mb[k][j];
      mc[i][j] = s;
    }
  }
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int s = 0;
      for (int k = 0; k < 4; k++) s += ia[i][k] * ib[k][j];
      if ((int)mc[i][j] != s) return 1;
    }
  }

  /* 2: polynomial 3x^3 - 2x^2 + x - 7 by Horner's rule at x = -4..4 */
  for (int x = -4; x <= 4; x++) {
    float fx = (float)x;
    float p = ((3.0f * fx - 2.0f) * fx + 1.0f) * fx - 7.0f;
    int q = ((3 * x - 2) * x + 1) * x - 7;
    if ((int)p != q) return 2;
  }

  /* 3: Newton iterations for the square roots of perfect squares converge to the exact root,
   * and fsqrt.s agrees */
  for (int n = 1; n <= 40; n++) {
    float v = (float)(n * n);
    float r = v;
    for (int it = 0; it < 30; it++) r = 0.5f * (r + v / r);
    if (r != (float)n) return 3;
    if (fsqrt(v) != (float)n) return 4;
  }

  /* 4: sorting by float compares against the integer order */
  for (int i = 0; i < 32; i++) keys[i] = (float)((int)(rnd() % 2001u) - 1000) * 0.25f;
  for (int i = 1; i < 32; i++) {
    float v = keys[i];
    int j = i - 1;
    while (j >= 0 && keys[j] > v) {
      keys[j + 1] = keys[j];
      j--;
    }
    keys[j + 1] = v;
  }
  for (int i = 1; i < 32; i++) {
    if (keys[i - 1] > keys[i]) return 5;
    if ((int)(keys[i - 1] * 4.0f) > (int)(keys[i] * 4.0f)) return 6;
  }

  /* 5: sums of powers of two: 1/2 + 1/4 + ... + 1/2^20 = 1 - 2^-20 exactly */
  float h = 0.0f;
  float t = 1.0f;
  for (int i = 0; i < 20; i++) {
    t *= 0.5f;
    h += t;
  }
  if (bits(h) != 0x3f7ffff0u) return 7;

  /* 6: conversions of integers up to 2^24 are exact both ways; unsigned too */
  for (int i = 0; i < 64; i++) {
    int v = (int)(rnd() & 0x00ffffffu) - 0x00800000;
    if ((int)(float)v != v) return 8;
    uint32_t u = rnd() & 0x00ffffffu;
    if ((uint32_t)(float)u != u) return 9;
  }

  /* 7: dot product of 64 small integers, FMA contraction allowed: exact either way */
  {
    float acc = 0.0f;
    int iacc = 0;
    for (int i = 0; i < 64; i++) {
      int a = (int)(rnd() % 31u) - 15;
      int b = (int)(rnd() % 31u) - 15;
      acc += (float)a * (float)b;
      iacc += a * b;
    }
    if ((int)acc != iacc) return 10;
    tb_result[0] = bits(acc);
  }

  /* 8: no flag but NX was raised by the exact arithmetic above (the conversions of sorted keys
   * are exact; 0.25 steps) */
  {
    uint32_t fl = TB_CSR_READ(fflags);
    if ((fl & ~1u) != 0) return 11;
  }
  return 0;
}
