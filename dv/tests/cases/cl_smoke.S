/* cl_smoke.S: smoke program of the two-core cluster (dv/cluster_smoke, make test-cluster-smoke).
 * Both cores run it from AXI memory at 0x8000_0000, through their I-caches and the L2. Each
 * core stores its signature 0xC0DE0000 + hart into its own line, adds 1 to a shared counter
 * with 64 AMOADDs, waits until the counter is 128 and the other core's signature is visible,
 * and reports on its peripheral port: the cluster page's CL_CORE (offset 0), the counter
 * (offset 4), the other core's signature (offset 8), then a done word 0 (offset 12). It has no
 * crt0: it uses no stack, no data section and no trap. Built without the project's crt0 and
 * linker script (dv/cluster_smoke/smoke.mk), so it is not one of the ib_top programs. */
#define CL_PAGE   0x2000F000
#define CL_CORE   0x004
#define RESULT    0x80010000
#define COUNTER   0x80010100
#define PERIPH    0x40000000
#define SIG_BASE  0xC0DE0000
#define AMO_COUNT 64

  .section .text.init, "ax"
  .globl _start
_start:
  csrr s0, mhartid
  andi s0, s0, 1              /* hart_id_i is 0 in the smoke bench: core c is hart c */
  li   s1, CL_PAGE
  lw   s2, CL_CORE(s1)        /* the index of this core, from the cluster register block */

  /* Signature in this core's line of RESULT (64 bytes apart: two lines). */
  li   t0, RESULT
  slli t1, s0, 6
  add  t0, t0, t1
  li   t2, SIG_BASE
  or   t2, t2, s0
  sw   t2, 0(t0)

  /* Shared counter: AMO_COUNT increments from each core. */
  li   t0, COUNTER
  li   t3, AMO_COUNT
  li   t4, 1
1:
  amoadd.w zero, t4, (t0)
  addi t3, t3, -1
  bnez t3, 1b

  /* Wait for both cores' increments. */
  li   t3, 2 * AMO_COUNT
2:
  lw   t5, 0(t0)
  bne  t5, t3, 2b

  /* The other core's signature (memory starts as zero). */
  xori t1, s0, 1
  slli t1, t1, 6
  li   t0, RESULT
  add  t0, t0, t1
3:
  lw   t6, 0(t0)
  beqz t6, 3b

  /* Report on the peripheral port. */
  li   t0, PERIPH
  sw   s2, 0(t0)
  sw   t5, 4(t0)
  sw   t6, 8(t0)
  sw   zero, 12(t0)
4:
  wfi
  j    4b
