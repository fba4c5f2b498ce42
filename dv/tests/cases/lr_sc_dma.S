/* lr_sc_dma.S: a DMA write between LR and SC (run by the lr_sc_dma test, which watches the
 * retirement of each LR.W, then writes through the AXI slave port and, after that write's
 * response, stores the case number to the flag word by a second DMA write).
 *   case 1  DMA write to another word of the reserved 32-byte granule: the SC fails, memory keeps
 *           the DMA data and the word the SC addressed is unchanged
 *   case 2  DMA write to the next granule: the SC succeeds
 *   case 3  DMA write to the reserved word itself: the SC fails, the word holds the DMA data
 * The program waits for the flag between LR and SC. DMA data: 0xd1d1d1d1 (case 1, word 2 of the
 * granule), 0xd2d2d2d2 (case 2, word 0 of the next granule), 0xd3d3d3d3 (case 3, word 0). */
#include "ib_tb_asm.h"

#define WAIT_FLAG(n)   \
1:                     \
  lw t3, 0(s1);        \
  li t6, n;            \
  bne t3, t6, 1b

  .text
  .globl main
main:
  la s0, resv
  la s1, flag
  /* case 1 */
  li t0, 0x11111111
  sw t0, 0(s0)
  lr.w t1, (s0)
  WAIT_FLAG(1)
  li t2, 0x21212121
  sc.w t4, t2, (s0)
  CHECK(1, t4, 1)
  lw t0, 0(s0)
  CHECK(2, t0, 0x11111111)
  lw t0, 8(s0)
  CHECK(3, t0, 0xd1d1d1d1)
  /* distance from the case 1 DMA write */
  li t5, 64
2:
  addi t5, t5, -1
  bnez t5, 2b
  /* case 2 */
  lr.w t1, (s0)
  WAIT_FLAG(2)
  li t2, 0x22222222
  sc.w t4, t2, (s0)
  CHECK(4, t4, 0)
  lw t0, 0(s0)
  CHECK(5, t0, 0x22222222)
  lw t0, 32(s0)
  CHECK(6, t0, 0xd2d2d2d2)
  /* case 3 */
  lr.w t1, (s0)
  WAIT_FLAG(3)
  li t2, 0x23232323
  sc.w t4, t2, (s0)
  CHECK(7, t4, 1)
  lw t0, 0(s0)
  CHECK(8, t0, 0xd3d3d3d3)
  li a0, 0
  ret

  .data
  .balign 64
  .globl resv
resv:
  .word 0, 0, 0, 0, 0, 0, 0, 0
next:
  .word 0, 0, 0, 0, 0, 0, 0, 0
  .globl flag
flag:
  .word 0, 0
