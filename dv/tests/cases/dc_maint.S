/* dc_maint.S: Zicbom and the whole-cache operations on AXI memory, run by the dc_maint test,
 * which checks the AXI memory model's contents at each SYNC point (see ib_test_dc_maint) and
 * writes new data behind the cache where a DMA input is modelled. Blocks (offsets from DC_BASE,
 * each in its own set): A 0x000, B 0x040, C 0x080, D 0x0c0, E0..E7 0x100..0x1e0, F 0x300,
 * U1 0x340, U2 0x380, U3 0x3c0.
 *   1  A and B written, cbo.clean A: A in memory, B not (write-back cache)
 *   2  cbo.clean A again (clean line: no second write), cbo.flush B: B in memory
 *   3  A written again, cbo.inval A: the dirty data is dropped, A reads its cleaned data
 *   4  C read, cbo.inval C; the test writes C behind the cache; C reads the new data
 *   5  D read, cbo.flush D; the test writes D behind the cache; D reads the new data
 *   6  E0..E7 written, whole-cache clean: all in memory, each written once
 *   7  E0..E3 written, whole-cache flush: in memory, E0 read again from memory
 *   8  F written, whole-cache invalidate: F dropped, reads its initial data
 *   9  U-mode with menvcfg CBCFE = 1, CBIE = 01: cbo.inval U1 is a flush (U1 in memory)
 *  10  U-mode with CBIE = 11: cbo.inval U2 drops it; CBIE = 00, CBCFE = 0: cbo.clean and
 *      cbo.inval are illegal instructions (two traps counted)
 * The PMP entry 0 is set to NAPOT over the whole address space (RWX) before U-mode. */
#include "ib_tb_asm.h"
#include "ib_dc_asm.h"

  .text
  .globl trap_vector
  .balign 4
trap_vector:
  csrr t0, mcause
  li t1, 8
  beq t0, t1, 1f
  /* illegal instruction in U-mode: counted, skipped */
  la t1, n_illegal
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
1:
  /* ECALL from U-mode: return from to_user in M-mode */
  csrw mepc, s10
  li t1, 0x1800
  csrs mstatus, t1
  mret

/* Runs the code at a1 in U-mode; it returns with ecall. */
to_user:
  mv s10, ra
  csrw mepc, a1
  li t1, 0x1800
  csrc mstatus, t1
  mret

  .globl main
main:
  mv s11, ra
  li s0, DC_BASE
  addi s1, s0, 0x040
  addi s2, s0, 0x080
  addi s3, s0, 0x0c0
  addi s4, s0, 0x100
  addi s5, s0, 0x300
  addi s6, s0, 0x340
  addi s7, s0, 0x380
  addi s8, s0, 0x3c0
  /* 1 */
  FILL(s0, 0xa1000000)
  FILL(s1, 0xb1000000)
  cbo.clean (s0)
  SYNC(1)
  VERIFY(1, s0, 0xa1000000)
  /* 2 */
  cbo.clean (s0)
  cbo.flush (s1)
  SYNC(2)
  VERIFY(2, s1, 0xb1000000)
  /* 3 */
  FILL(s0, 0xa2000000)
  cbo.inval (s0)
  SYNC(3)
  VERIFY(3, s0, 0xa1000000)
  /* 4 */
  VERIFY_INIT(4, s2, 0x080)
  cbo.inval (s2)
  SYNC(4)
  VERIFY(5, s2, 0xc9000000)
  /* 5 */
  VERIFY_INIT(6, s3, 0x0c0)
  cbo.flush (s3)
  SYNC(5)
  VERIFY(7, s3, 0xd9000000)
  /* 6 */
  mv a2, s4
  li a3, 8
  li a4, 0xe1000000
1:
  FILL(a2, 0xe1000000)
  addi a2, a2, 32
  addi a3, a3, -1
  bnez a3, 1b
  WHOLE(2)
  SYNC(6)
  VERIFY(8, s4, 0xe1000000)
  /* 7 */
  mv a2, s4
  li a3, 4
1:
  FILL(a2, 0xe2000000)
  addi a2, a2, 32
  addi a3, a3, -1
  bnez a3, 1b
  WHOLE(4)
  SYNC(7)
  VERIFY(9, s4, 0xe2000000)
  /* 8 */
  FILL(s5, 0xf1000000)
  WHOLE(3)
  SYNC(8)
  VERIFY_INIT(10, s5, 0x300)
  /* 9: PMP entry 0 NAPOT over everything, RWX */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li t0, 0x50
  csrw menvcfg, t0
  FILL(s6, 0xc1000000)
  la a1, user_inval_u1
  call to_user
  SYNC(9)
  VERIFY(11, s6, 0xc1000000)
  /* 10 */
  li t0, 0x70
  csrw menvcfg, t0
  FILL(s7, 0xc2000000)
  la a1, user_inval_u2
  call to_user
  SYNC(10)
  VERIFY_INIT(12, s7, 0x380)
  csrw menvcfg, zero
  la a1, user_illegal
  call to_user
  la t0, n_illegal
  lw t1, 0(t0)
  CHECK(13, t1, 2)
  mv ra, s11
  li a0, 0
  ret

user_inval_u1:
  cbo.inval (s6)
  ecall
user_inval_u2:
  cbo.inval (s7)
  cbo.clean (s7)
  ecall
user_illegal:
  cbo.clean (s8)
  cbo.inval (s8)
  ecall

  DC_SYNC_DATA
  .balign 4
n_illegal:
  .word 0
