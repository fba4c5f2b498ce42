/* ftl_kernel.c: flash-translation-layer kernel for the IPC figure (code in ITCM, data in DTCM).
 * Requests are handled in pairs. For each: hash the logical block address (multiplicative hash
 * with Zbb rotates), walk the hash bucket's chain in the mapping table to the physical page, find
 * a free block in the allocation bitmap (Zbb ctz, andn), build the page descriptor (Zbkb pack,
 * packh, brev8; big-endian fields). The CRC-32 (reflected polynomial 0xEDB88320) of both
 * descriptors is computed together, slicing by four bytes (four 256-entry tables in DTCM), the
 * big-endian words converted with Zbb rev8. The CRCs are checked against a plain bitwise CRC-32
 * of the same bytes outside the measured region. Result words: 0 minstret delta, 1 mcycle delta
 * over the kernel. Exit code 0 = pass. With IB_TB_CODE_AXI (code in AXI memory) the kernel runs
 * once before the measured pass, which then fetches from the warm I-cache. */
#include "ib_tb_io.h"

/* IB_TB_SMALL_TCM: the channel configuration's 8 KiB DTCM holds a smaller table */
#ifdef IB_TB_SMALL_TCM
#define N_ENTRIES 64
#define N_BUCKETS 32
#define N_REQ 32
#else
#define N_ENTRIES 512
#define N_BUCKETS 128
#define N_REQ 256
#endif
#define DESC_WORDS 6

typedef struct {
  uint32_t lba;
  uint32_t ppa;
  uint32_t next; /* index + 1 of the next entry in the bucket, 0 = end */
} map_ent_t;

static map_ent_t map[N_ENTRIES];
static uint32_t bucket[N_BUCKETS];
static uint32_t crc_tab[4][256];
static uint32_t alloc_bitmap[16];
static uint32_t req_lba[N_REQ];
static uint32_t out_crc[N_REQ];
static uint32_t desc_log[N_REQ][DESC_WORDS];

static inline uint32_t rol32(uint32_t x, unsigned r) { return (x << r) | (x >> (32 - r)); }

static inline uint32_t brev8(uint32_t x) {
  uint32_t r;
  __asm__("brev8 %0, %1" : "=r"(r) : "r"(x));
  return r;
}

static inline uint32_t pack(uint32_t a, uint32_t b) {
  uint32_t r;
  __asm__("pack %0, %1, %2" : "=r"(r) : "r"(a), "r"(b));
  return r;
}

static inline uint32_t packh(uint32_t a, uint32_t b) {
  uint32_t r;
  __asm__("packh %0, %1, %2" : "=r"(r) : "r"(a), "r"(b));
  return r;
}

static inline uint32_t lba_hash(uint32_t lba) {
  uint32_t h = lba * 0x9e3779b1u;
  h ^= rol32(h, 13);
  h += rol32(lba, 7);
  return h;
}

/* One slicing-by-4 step of the reflected CRC-32 over the next four message bytes in x. */
static inline uint32_t crc_step(uint32_t crc, uint32_t x) {
  x ^= crc;
  return crc_tab[3][x & 0xff] ^ crc_tab[2][(x >> 8) & 0xff] ^ crc_tab[1][(x >> 16) & 0xff] ^
         crc_tab[0][x >> 24];
}

/* CRC-32 of two descriptors of n big-endian words each (message bytes in memory order of the
 * big-endian words: the most significant byte of each word first). */
static void crc32_pair(const uint32_t *a, const uint32_t *b, int n, uint32_t *ra, uint32_t *rb) {
  uint32_t ca = 0xffffffffu;
  uint32_t cb = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    ca = crc_step(ca, __builtin_bswap32(a[i]));
    cb = crc_step(cb, __builtin_bswap32(b[i]));
  }
  *ra = ~ca;
  *rb = ~cb;
}

/* Reference: bitwise CRC-32 of the same bytes (most significant byte of each word first), no
 * table, no bit-manipulation instructions. */
static uint32_t crc32_ref(const uint32_t *w, int n) {
  uint32_t crc = 0xffffffffu;
  for (int i = 0; i < n; i++) {
    for (int b = 3; b >= 0; b--) {
      crc ^= (w[i] >> (8 * b)) & 0xffu;
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (0xedb88320u & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

static uint32_t rng = 0x1234abcdu;
static uint32_t next_rand(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static void setup(void) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xedb88320u & (0u - (c & 1u)));
    crc_tab[0][i] = c;
  }
  for (uint32_t i = 0; i < 256; i++) {
    for (int t = 1; t < 4; t++) {
      uint32_t p = crc_tab[t - 1][i];
      crc_tab[t][i] = (p >> 8) ^ crc_tab[0][p & 0xff];
    }
  }
  for (int b = 0; b < N_BUCKETS; b++) bucket[b] = 0;
  for (int i = 0; i < N_ENTRIES; i++) {
    uint32_t lba = next_rand() & 0x00ffffffu;
    uint32_t b = lba_hash(lba) & (N_BUCKETS - 1);
    map[i].lba = lba;
    map[i].ppa = next_rand();
    map[i].next = bucket[b];
    bucket[b] = (uint32_t)i + 1;
    if (i < N_REQ) req_lba[i] = lba;
  }
  for (int i = 0; i < 16; i++) alloc_bitmap[i] = next_rand() | 0x80000000u;
}

/* Maps one request and builds its descriptor. */
static inline void map_request(int r) {
  uint32_t lba = req_lba[r];
  uint32_t idx = bucket[lba_hash(lba) & (N_BUCKETS - 1)];
  uint32_t ppa = 0xffffffffu;
  while (idx != 0) {
    const map_ent_t *e = &map[idx - 1];
    if (e->lba == lba) {
      ppa = e->ppa;
      break;
    }
    idx = e->next;
  }
  /* allocation: lowest free (zero) bit of one bitmap word, then mark it used */
  uint32_t *bw = &alloc_bitmap[lba & 15];
  uint32_t freebits = ~*bw;
  uint32_t blk = freebits ? (uint32_t)__builtin_ctz(freebits) : 32u;
  *bw |= freebits & (0u - freebits);
  uint32_t *d = desc_log[r];
  d[0] = __builtin_bswap32(lba);
  d[1] = __builtin_bswap32(ppa);
  d[2] = pack(ppa >> 16, lba);
  d[3] = packh(blk, r) | (rol32(lba, 11) & ~0xffffu);
  d[4] = (ppa & ~lba) ^ brev8(rol32(ppa, 3));
  d[5] = blk;
}

static void kernel(void) {
  for (int r = 0; r < N_REQ; r += 2) {
    map_request(r);
    map_request(r + 1);
    crc32_pair(desc_log[r], desc_log[r + 1], DESC_WORDS, &out_crc[r], &out_crc[r + 1]);
  }
}

int main(void) {
  setup();
#ifdef IB_TB_CODE_AXI
  /* Code in AXI memory: one pass first, so that the measured pass runs from the warm I-cache. */
  kernel();
#endif
  uint32_t i0 = TB_CSR_READ(minstret);
  uint32_t c0 = TB_CSR_READ(mcycle);
  kernel();
  uint32_t c1 = TB_CSR_READ(mcycle);
  uint32_t i1 = TB_CSR_READ(minstret);
  tb_result[0] = i1 - i0;
  tb_result[1] = c1 - c0;
  for (int r = 0; r < N_REQ; r++) {
    if (out_crc[r] != crc32_ref(desc_log[r], DESC_WORDS)) return 1;
    if (desc_log[r][1] == 0xffffffffu) return 2; /* every requested LBA is mapped */
    if (__builtin_bswap32(desc_log[r][0]) != req_lba[r]) return 3;
  }
  return 0;
}
