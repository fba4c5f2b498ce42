/* periph_timeout.S: the peripheral port's response timeout (run by the periph_timeout test, which
 * sets the latency of each bus access in this order: A 1, B 1, C 600, G1 1, G2 1, H 256, I 256,
 * I2 1, J 257, K 1; the port times out when no response comes in the 256 cycles after the
 * request).
 *   A, B  a store and a load answered in the next cycle
 *   C     a load whose response is withheld past the timeout: precise load access fault, mtval =
 *         address; the response comes later and is dropped
 *   D, E  a load and a store while that response is still to come: access faults without a bus
 *         cycle
 *   G     after the late response: a store and a load work again (the load returns its own
 *         value, not the late one)
 *   H, I  a load and a store answered in the cycle the counter expires: normal responses
 *   J     a store answered one cycle after the expiry: precise store access fault
 *   K     the port works at once after J's late response
 * The trap handler counts traps and records mcause and mtval, then skips the instruction. */
#include "ib_tb_asm.h"

#define PERIPH 0x40000000

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  TRAP_RECORD_SKIP4(trap_rec)

  .globl main
main:
  li s0, PERIPH
  la s1, trap_rec
  /* A, B */
  li t1, 0x11111111
  sw t1, 0(s0)
  lw t0, 0(s0)
  CHECK(1, t0, 0x11111111)
  /* C: timeout */
  lw t0, 4(s0)
  lw t4, 0(s1)
  CHECK(2, t4, 1)
  lw t4, 4(s1)
  CHECK(3, t4, 5)
  lw t4, 8(s1)
  CHECK(4, t4, PERIPH + 4)
  /* D, E: quarantined */
  lw t0, 8(s0)
  sw t1, 8(s0)
  lw t4, 0(s1)
  CHECK(5, t4, 3)
  lw t4, 4(s1)
  CHECK(6, t4, 7)
  lw t4, 8(s1)
  CHECK(7, t4, PERIPH + 8)
  /* wait 1000 cycles: C's response (600 cycles after its request) has come */
  csrr t2, mcycle
1:
  csrr t3, mcycle
  sub t3, t3, t2
  li t6, 1000
  bltu t3, t6, 1b
  /* G */
  li t1, 0x22222222
  sw t1, 12(s0)
  lw t0, 12(s0)
  CHECK(8, t0, 0x22222222)
  /* H, I: responses in the expiry cycle */
  lw t0, 0(s0)
  CHECK(9, t0, 0x11111111)
  li t1, 0x33333333
  sw t1, 16(s0)
  lw t0, 16(s0)
  CHECK(10, t0, 0x33333333)
  lw t4, 0(s1)
  CHECK(11, t4, 3)
  /* J: one cycle too late */
  sw t1, 20(s0)
  lw t4, 0(s1)
  CHECK(12, t4, 4)
  lw t4, 4(s1)
  CHECK(13, t4, 7)
  lw t4, 8(s1)
  CHECK(14, t4, PERIPH + 20)
  /* K */
  lw t0, 12(s0)
  CHECK(15, t0, 0x22222222)
  li a0, 0
  ret

  .data
  .balign 8
trap_rec:
  .word 0, 0, 0
