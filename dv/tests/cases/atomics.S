/* atomics.S: LR/SC (success, failure without a reservation, reservation cleared by a trap and by
 * MRET), every AMO on the DTCM with the old value returned and the memory result checked (values
 * from the A extension's definitions), aq/rl forms, FENCE, and FENCE.I after rewriting an
 * instruction in ITCM (the new instruction must execute). */
#include "ib_tb_asm.h"

#define AMO_CHECK(n, op, init, operand, old, new) \
  li t0, init;                                     \
  sw t0, 0(s0);                                    \
  li t1, operand;                                  \
  op t2, t1, (s0);                                 \
  CHECK(n, t2, old);                               \
  lw t3, 0(s0);                                    \
  CHECK(n, t3, new)

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  .globl main
main:
  la s0, word
  /* LR/SC success */
  li t0, 100
  sw t0, 0(s0)
  lr.w t1, (s0)
  CHECK(1, t1, 100)
  addi t1, t1, 1
  sc.w t2, t1, (s0)
  CHECK(2, t2, 0)
  lw t3, 0(s0)
  CHECK(3, t3, 101)
  /* SC without a reservation fails and leaves memory */
  li t1, 555
  sc.w t2, t1, (s0)
  beqz t2, fail
  lw t3, 0(s0)
  CHECK(4, t3, 101)
  /* a trap between LR and SC clears the reservation */
  lr.w t1, (s0)
  ecall
  sc.w t2, t1, (s0)
  beqz t2, fail
  /* aq/rl forms */
  lr.w.aq t1, (s0)
  sc.w.rl t2, t1, (s0)
  CHECK(5, t2, 0)
  /* AMOs */
  AMO_CHECK(6, amoswap.w, 0x11111111, 0x22222222, 0x11111111, 0x22222222)
  AMO_CHECK(7, amoadd.w, 0x7fffffff, 1, 0x7fffffff, 0x80000000)
  AMO_CHECK(8, amoxor.w, 0xff00ff00, 0x0ff00ff0, 0xff00ff00, 0xf0f0f0f0)
  AMO_CHECK(9, amoand.w, 0xff00ff00, 0x0ff00ff0, 0xff00ff00, 0x0f000f00)
  AMO_CHECK(10, amoor.w, 0xff00ff00, 0x0ff00ff0, 0xff00ff00, 0xfff0fff0)
  AMO_CHECK(11, amomin.w, 0xfffffffe, 3, 0xfffffffe, 0xfffffffe)
  AMO_CHECK(12, amomax.w, 0xfffffffe, 3, 0xfffffffe, 3)
  AMO_CHECK(13, amominu.w, 0xfffffffe, 3, 0xfffffffe, 3)
  AMO_CHECK(14, amomaxu.w, 0xfffffffe, 3, 0xfffffffe, 0xfffffffe)
  AMO_CHECK(15, amoadd.w.aqrl, 5, 7, 5, 12)
  /* AMO with rd = x0 and back-to-back AMOs on the neighbouring word */
  li t1, 3
  addi t2, s0, 4
  amoadd.w zero, t1, (t2)
  amoadd.w zero, t1, (t2)
  lw t3, 4(s0)
  CHECK(16, t3, 6)
  /* FENCE orders the stores before the load */
  li t0, 0x1234
  sw t0, 8(s0)
  fence rw, rw
  lw t3, 8(s0)
  CHECK(17, t3, 0x1234)
  /* FENCE.I: rewrite "li a0, 1" into "li a0, 42" and execute it */
  call patch_site
  CHECK(18, a0, 1)
  la t0, patch_site
  li t1, 0x02a00513
  sw t1, 0(t0)
  fence.i
  call patch_site
  CHECK(19, a0, 42)
  li a0, 0
  j tb_exit
fail:
  FAIL(99)

  .balign 4
patch_site:
  .word 0x00100513
  ret

  .data
  .balign 16
word:
  .word 0, 0, 0, 0
