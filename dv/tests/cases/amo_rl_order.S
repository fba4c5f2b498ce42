/* amo_rl_order.S: an AMO or SC with .rl on the DTCM behind an older store to AXI memory that is
 * not yet performed (run by the amo_rl_order test, which delays the AXI memory's B and R by
 * hundreds of cycles and reads the DTCM words through the AXI slave port meanwhile).
 *   case 0  D-cache disabled: SW to AXI memory (an uncached posted store, waits for its B),
 *           then amoswap.w.rl to DTCM word 0 of amo_words
 *   case 1  D-cache disabled: LR.W of DTCM word 1, SW to AXI memory, sc.w.rl to word 1
 *   case 2  D-cache enabled: SW to a line of AXI memory not in the D-cache (write-allocate miss,
 *           held in an MSHR until the refill), then amoswap.w.rl to word 2
 *   case 3  D-cache enabled: LR.W of word 3, SW to another missing line, sc.w.rl to word 3
 * The words of amo_words are 8 bytes apart (one slave-port beat each); each holds 0x01d0000k at
 * the start and 0x600d000k after its case. After each case: FENCE, the AMO's old value or the
 * SC's result checked, the DTCM word and the AXI word loaded and checked. */
#include "ib_tb_asm.h"

#define AXI_W0 0x81000300  /* case 0 store (uncached) */
#define AXI_W1 0x81000400  /* case 1 store (uncached) */
#define AXI_W2 0x81000104  /* case 2 store (cacheable miss) */
#define AXI_W3 0x81000208  /* case 3 store (cacheable miss) */

  .text
  .globl main
main:
  la s0, amo_words
  li t0, 1                /* mcachectl: IC_EN, D-cache disabled */
  csrw 0x7c0, t0
  /* case 0 */
  li s1, AXI_W0
  li t1, 0x5701a000
  li t2, 0x600d0000
  sw t1, 0(s1)
  amoswap.w.rl t3, t2, (s0)
  fence
  CHECK(1, t3, 0x01d00000)
  lw t0, 0(s0)
  CHECK(2, t0, 0x600d0000)
  lw t0, 0(s1)
  CHECK(3, t0, 0x5701a000)
  /* case 1 */
  addi s2, s0, 8
  li s1, AXI_W1
  li t1, 0x5701a001
  li t2, 0x600d0001
  lr.w t3, (s2)
  sw t1, 0(s1)
  sc.w.rl t4, t2, (s2)
  fence
  CHECK(4, t3, 0x01d00001)
  CHECK(5, t4, 0)
  lw t0, 0(s2)
  CHECK(6, t0, 0x600d0001)
  lw t0, 0(s1)
  CHECK(7, t0, 0x5701a001)
  /* cases 2 and 3 with the D-cache enabled */
  li t0, 3
  csrw 0x7c0, t0
  /* case 2 */
  addi s2, s0, 16
  li s1, AXI_W2
  li t1, 0x5701a002
  li t2, 0x600d0002
  sw t1, 0(s1)
  amoswap.w.rl t3, t2, (s2)
  fence
  CHECK(8, t3, 0x01d00002)
  lw t0, 0(s2)
  CHECK(9, t0, 0x600d0002)
  lw t0, 0(s1)
  CHECK(10, t0, 0x5701a002)
  /* case 3 */
  addi s2, s0, 24
  li s1, AXI_W3
  li t1, 0x5701a003
  li t2, 0x600d0003
  lr.w t3, (s2)
  sw t1, 0(s1)
  sc.w.rl t4, t2, (s2)
  fence
  CHECK(11, t3, 0x01d00003)
  CHECK(12, t4, 0)
  lw t0, 0(s2)
  CHECK(13, t0, 0x600d0003)
  lw t0, 0(s1)
  CHECK(14, t0, 0x5701a003)
  li a0, 0
  ret

  .data
  .balign 32
  .globl amo_words
amo_words:
  .word 0x01d00000, 0, 0x01d00001, 0, 0x01d00002, 0, 0x01d00003, 0
