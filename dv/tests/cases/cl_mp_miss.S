/* cl_mp_miss.S: message passing between the cores (RVWMO litmus test MP) with the flag written
 * by amoswap.w.rl, core 0's data store merged into the refill of a load miss. Both cores run
 * the rounds from their own ITCM (the kernel is copied there first). D is the data line, F the
 * flag word (its own line), C the barrier word. NR rounds; in round r
 *   core 1 stores r to word 2 of D (it takes the line, core 0's copy goes), then enters the
 *          barrier (amoadd.w of 1 to C, loads C until it is at least 2r), then loads F until
 *          it is r, fence r,r, then loads word 0 of D, which must be r (check 1);
 *   core 0 enters the barrier, waits 0 to 31 loop turns (CL_DELAY), loads word 1 of D (a
 *          miss), stores r to word 0 of D (it joins the refill of that miss), then writes r to
 *          F with amoswap.w.rl (its old value must be r - 1: check 2).
 * The release ordering of the swap makes core 0's data store visible before the flag. */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define NR 200
#define KERNEL_ORG 0x0       /* ITCM */
#define KERNEL_PAD 128       /* zero words behind the copy (fetch runs ahead of the ret) */

  .text
  .globl main
main:
  CL_INIT
  cl_kernel_to_itcm KERNEL_ORG, KERNEL_PAD
  la s0, mp_d
  la s1, mp_f
  la s2, cl_barrier
  li t0, KERNEL_ORG
  jalr ra, 0(t0)
  /* a0: 0, or the failing check */
  beqz a0, 3f
  j tb_exit
3:
  PASS

/* The rounds, run from the ITCM: position-independent (no auipc), addresses in registers.
 * s0 D, s1 F, s2 C, s11 the role; returns a0 = 0 or the number of the failing check. */
  .balign 8
k_begin:
  li s3, 1
  li s4, NR
k_round:
  beqz s11, k_core0
  /* core 1 */
  sw s3, 8(s0)
  li t4, 1
  amoadd.w t6, t4, (s2)
  slli t4, s3, 1
4:
  lw t6, 0(s2)
  blt t6, t4, 4b
5:
  lw t0, 0(s1)
  bne t0, s3, 5b
  fence r, r
  lw t1, 0(s0)
  bne t1, s3, k_fail1
  j k_next
k_core0:
  li t4, 1
  amoadd.w t6, t4, (s2)
  slli t4, s3, 1
6:
  lw t6, 0(s2)
  blt t6, t4, 6b
  CL_DELAY(31)
  lw t0, 4(s0)
  sw s3, 0(s0)
  amoswap.w.rl t1, s3, (s1)
  addi t2, s3, -1
  bne t1, t2, k_fail2
k_next:
  addi s3, s3, 1
  ble s3, s4, k_round
  li a0, 0
  ret
k_fail1:
  li a0, 1
  ret
k_fail2:
  li a0, 2
  ret
  .balign 4
k_end:

  .section .shared, "aw", @progbits
  CL_LINE(mp_d)
  CL_LINE(mp_pad0)
  CL_LINE(mp_f)
  CL_LINE(mp_pad1)
  CL_SHARED_BARRIER
