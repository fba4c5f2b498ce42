/* excl_mem.S: LR.W/SC.W and AMO counters on non-cacheable AXI memory, the memory attribute
 * regions and an uncached fetch (run by the axi_excl_mem test: the data master's memory model
 * has exclusive monitors, fails some exclusive writes at random, and another master increments
 * the counters between the core's exclusive reads and writes). DC_BASE holds 0x50000000 + o.
 *   phase 1  D-cache disabled: N increments of word A = DC_BASE + 0x1000 by LR/SC (retried until
 *            the SC succeeds) and N amoadd.w of 1 to word B = DC_BASE + 0x1040
 *   phase 2  both caches enabled; region change sequence (FENCE, whole D-cache flush, PMA_CFG0
 *            EN = 0, PMA_BASE0, PMA_CFG0 = 4 KiB enabled, FENCE.I) for region 0 over
 *            P2 = DC_BASE + 0x2000; N LR/SC increments of C = P2 and N amoadd.w to D = P2 + 0x40;
 *            eight word stores to P2 + 0x100 read back, a load of P2 + 0x200 (initial word)
 *   phase 3  region 1 over P3 = DC_BASE + 0x3000 by the same sequence; the code of func_src
 *            copied to P3 by word stores, FENCE.I, called: it returns 0x5a6
 *   end      both regions disabled by the sequence
 * The test checks the counters (initial word + N + the other master's increments), that no
 * line of P2 or P3 is refilled on the data master and that P3 is fetched one 64-bit block at a
 * time. The counts: result word 0 SC failures of phase 1, word 1 of phase 2. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

#define N 40
#define PMA_BASE0 0x20005100
#define PMA_CFG0  0x20005104
#define PMA_BASE1 0x20005108
#define PMA_CFG1  0x2000510c
#define PMA_4K_EN ((12 << 8) | 1)

/* Region change sequence: FENCE, whole D-cache flush, CFG = 0, BASE = base, CFG = cfg, FENCE.I
 * (uses t3, t4) */
#define REGION(basereg, cfgreg, base, cfg) \
  fence;                                   \
  WHOLE(4);                                \
  li t3, cfgreg;                           \
  sw zero, 0(t3);                          \
  li t3, basereg;                          \
  li t4, base;                             \
  sw t4, 0(t3);                            \
  li t3, cfgreg;                           \
  li t4, cfg;                              \
  sw t4, 0(t3);                            \
  fence.i

/* n LR/SC increments of the word at reg b; failures counted in s3 (uses t0, t1, t2) */
#define LRSC_INC(b, n) \
  li t2, n;            \
81:                    \
  lr.w t0, (b);        \
  addi t0, t0, 1;      \
  sc.w t1, t0, (b);    \
  beqz t1, 82f;        \
  addi s3, s3, 1;      \
  j 81b;               \
82:                    \
  addi t2, t2, -1;     \
  bnez t2, 81b

/* n amoadd.w of 1 to the word at reg b (uses t0, t1, t2) */
#define AMO_INC(b, n) \
  li t2, n;           \
  li t1, 1;           \
83:                   \
  amoadd.w t0, t1, (b); \
  addi t2, t2, -1;    \
  bnez t2, 83b

  .text
  .globl main
main:
  li s0, DC_BASE
  /* phase 1: D-cache disabled */
  li t0, 1
  csrw 0x7c0, t0
  li s3, 0
  li a1, DC_BASE + 0x1000
  LRSC_INC(a1, N)
  RESULT(0, s3)
  li a1, DC_BASE + 0x1040
  AMO_INC(a1, N)
  /* phase 2: caches enabled, region 0 over P2 */
  li t0, 3
  csrw 0x7c0, t0
  REGION(PMA_BASE0, PMA_CFG0, DC_BASE + 0x2000, PMA_4K_EN)
  li s3, 0
  li a1, DC_BASE + 0x2000
  LRSC_INC(a1, N)
  RESULT(1, s3)
  li a1, DC_BASE + 0x2040
  AMO_INC(a1, N)
  li a1, DC_BASE + 0x2100
  FILL(a1, 0x6b000000)
  VERIFY(10, a1, 0x6b000000)
  li a1, DC_BASE + 0x2200
  lw t0, 0(a1)
  CHECK(11, t0, 0x50002200)
  /* phase 3: region 1 over P3, code copied there and called */
  REGION(PMA_BASE1, PMA_CFG1, DC_BASE + 0x3000, PMA_4K_EN)
  la a1, func_src
  la a2, func_end
  li a3, DC_BASE + 0x3000
1:
  lw t0, 0(a1)
  sw t0, 0(a3)
  addi a1, a1, 4
  addi a3, a3, 4
  bltu a1, a2, 1b
  fence.i
  li t0, DC_BASE + 0x3000
  jalr ra, t0
  CHECK(12, a0, 0x5a6)
  /* both regions disabled */
  REGION(PMA_BASE0, PMA_CFG0, 0, 0)
  REGION(PMA_BASE1, PMA_CFG1, 0, 0)
  li a0, 0
  j tb_exit

  .balign 4
func_src:
  li a0, 0x5a5
  addi a0, a0, 1
  ret
  .balign 4
func_end:
