/* c_mix.c: self-checking C mix: insertion sort, string and memory copies, 32- and 64-bit
 * multiply and divide, bit tricks that the compiler maps to Zba/Zbb/Zbs instructions, a
 * function-pointer table (indirect calls) and recursion (return stack). Expected values are
 * computed from the definitions at run time by independent code paths. Exit code 0 = pass. */
#include "ib_tb_io.h"

static uint32_t seed = 12345u;
static uint32_t rnd(void) {
  seed ^= seed << 13;
  seed ^= seed >> 17;
  seed ^= seed << 5;
  return seed;
}

static int arr[64];
static char buf_a[96];
static char buf_b[96];

static void isort(int *a, int n) {
  for (int i = 1; i < n; i++) {
    int v = a[i];
    int j = i - 1;
    while (j >= 0 && a[j] > v) {
      a[j + 1] = a[j];
      j--;
    }
    a[j + 1] = v;
  }
}

static unsigned popcount_slow(uint32_t x) {
  unsigned n = 0;
  for (int i = 0; i < 32; i++) n += (x >> i) & 1u;
  return n;
}

static int fib(int n) { return n < 2 ? n : fib(n - 1) + fib(n - 2); }

static uint32_t op_add(uint32_t a, uint32_t b) { return a + b; }
static uint32_t op_xor(uint32_t a, uint32_t b) { return a ^ b; }
static uint32_t op_rot(uint32_t a, uint32_t b) { return (a << (b & 31)) | (a >> ((32 - b) & 31)); }
static uint32_t (*const ops[3])(uint32_t, uint32_t) = {op_add, op_xor, op_rot};

int main(void) {
  int err = 0;
  /* sort */
  for (int i = 0; i < 64; i++) arr[i] = (int)(rnd() % 2001u) - 1000;
  isort(arr, 64);
  for (int i = 1; i < 64; i++)
    if (arr[i - 1] > arr[i]) err |= 1;
  /* byte copies with overlapping offsets */
  for (int i = 0; i < 96; i++) buf_a[i] = (char)(rnd() & 0x7f);
  for (int i = 0; i < 90; i++) buf_b[i + 3] = buf_a[i];
  for (int i = 0; i < 90; i++)
    if (buf_b[i + 3] != buf_a[i]) err |= 2;
  /* multiply and divide against shift-and-add and repeated subtraction */
  for (int k = 0; k < 16; k++) {
    uint32_t a = rnd(), b = rnd() | 1u;
    uint64_t p = (uint64_t)a * b, q = 0;
    for (int i = 0; i < 32; i++)
      if ((b >> i) & 1u) q += (uint64_t)a << i;
    if (p != q) err |= 4;
    uint32_t n = rnd() >> 22, d = (rnd() >> 27) + 1u, cnt = 0, r = n;
    while (r >= d) {
      r -= d;
      cnt++;
    }
    if (n / d != cnt || n % d != r) err |= 8;
    int32_t sn = (int32_t)rnd(), sd = (int32_t)(rnd() >> 20) - 2048;
    if (sd != 0 && (sn / sd) * sd + sn % sd != sn) err |= 8;
  }
  /* bit operations */
  for (int k = 0; k < 16; k++) {
    uint32_t x = rnd();
    if ((unsigned)__builtin_popcount(x) != popcount_slow(x)) err |= 16;
    if (x && (1u << (31 - __builtin_clz(x))) > x) err |= 16;
    if (__builtin_bswap32(x) != ((x >> 24) | ((x >> 8) & 0xff00u) | ((x << 8) & 0xff0000u) | (x << 24)))
      err |= 16;
    uint32_t y = rnd();
    uint32_t mx = x > y ? x : y;
    if (mx < x || mx < y) err |= 16;
    if ((x & ~y) != (x & (y ^ 0xffffffffu))) err |= 16;
  }
  /* indirect calls and recursion */
  uint32_t acc = 1;
  for (int k = 0; k < 30; k++) acc = ops[k % 3](acc, (uint32_t)k + 7u);
  uint32_t ref = 1;
  for (int k = 0; k < 30; k++) {
    uint32_t b = (uint32_t)k + 7u;
    if (k % 3 == 0) ref = ref + b;
    else if (k % 3 == 1) ref = ref ^ b;
    else ref = (ref << (b & 31)) | (ref >> ((32 - b) & 31));
  }
  if (acc != ref) err |= 32;
  if (fib(15) != 610) err |= 64;
  tb_result[0] = (uint32_t)err;
  return err;
}
