/* pmp.S: physical memory protection, directed. Entries 0 to 3 only (the channel configuration
 * has four); entry 3 is the background region (NAPOT over every address, RWX) unless a case
 * says otherwise. Cases: NA4 in U and M mode and the R/W legalization; NAPOT from 8 bytes to
 * the data area's size on the area and from 8 bytes to 4 GiB at address 0, with accesses on
 * both sides of each boundary; TOR with entry 0 (lower bound 0), TOR over two entries, an
 * empty TOR; the lowest-numbered match wins; U mode with no matching entry (fetch fault);
 * fetches of instructions whose halfwords lie in two granules or two fetch blocks, and of a
 * 16-bit instruction after a denied granule; AMO, LR and SC permissions; locked entries (TOR locking the address below it, NA4, applied to M mode, writes ignored,
 * cache-block operation and AMO denied). Every retired instruction is compared with the
 * reference model; the checks below (cause, mtval, trap counts) follow the PMP chapter. MPRV is
 * in pmp_mprv.S (it needs mnstatus, which the ISA simulator of the trace comparison lacks). */
#include "ib_pmp_asm.h"

  .globl main
main:
  mv s11, ra
  la s0, d_area
  li a2, 5
  /* Background: entry 3 NAPOT over every address, RWX; entries 0 to 2 off */
  li t0, -1
  csrw pmpaddr3, t0
  CFG0(0)

  /* ---- NA4, R only, at s0 ---- */
  srli t0, s0, 2
  csrw pmpaddr0, t0
  CFG0(A_NA4 | PR)
  ENTER_U(u_na4)
1:
  EXPECTN(1, 1, 7, s0)
  /* M mode: an unlocked entry does not apply */
  sw a1, 0(s0)
  lw a1, 0(s0)
  EXPECT_NONE(2)
  /* W without R is reserved: W stores 0 */
  CFG0(A_NA4 | PW | PX)
  csrr t1, pmpcfg0
  CHECK(3, t1, BG | A_NA4 | PX)

  /* ---- NAPOT on the data area, 8 bytes to AREA, no permission ---- */
  li s2, 8
5:
  srli t0, s0, 2
  srli t1, s2, 3
  addi t1, t1, -1
  or t0, t0, t1
  csrw pmpaddr0, t0
  CFG0(A_NAPOT)
  add s3, s0, s2
  addi s3, s3, -4
  add s4, s0, s2
  ENTER_U(u_napot)
1:
  EXPECTN(4, 2, 5, s3)
  slli s2, s2, 1
  li t0, AREA
  bleu s2, t0, 5b

  /* ---- NAPOT at address 0, 8 bytes to 4 GiB, R and X: stores to the data area fault once
   * the region covers it ---- */
  li s2, 0
5:
  li t1, 1
  sll t1, t1, s2
  addi t1, t1, -1
  csrw pmpaddr0, t1
  CFG0(A_NAPOT | PR | PX)
  srli t2, s0, 3
  sltu s5, t1, t2
  ENTER_U(u_napot0)
1:
  la t5, trap_rec
  lw t4, 0(t5)
  sw zero, 0(t5)
  xori s5, s5, 1
  li a0, 5
  bne t4, s5, tb_exit
  addi s2, s2, 1
  li t0, 30
  bltu s2, t0, 5b
  /* all ones: every address */
  li t0, -1
  csrw pmpaddr0, t0
  CFG0(A_NAPOT | PR | PX)
  ENTER_U(u_napot0)
1:
  EXPECTN(6, 1, 7, s0)

  /* ---- TOR with entry 0: [0, s0 + 16), R and X ---- */
  addi t0, s0, 16
  srli t0, t0, 2
  csrw pmpaddr0, t0
  CFG0(A_TOR | PR | PX)
  addi s3, s0, 12
  ENTER_U(u_tor0)
1:
  EXPECTN(7, 1, 7, s3)

  /* ---- TOR over entries 0 (off) and 1: [s0, s0 + 32), no permission ---- */
  srli t0, s0, 2
  csrw pmpaddr0, t0
  addi t0, s0, 32
  srli t0, t0, 2
  csrw pmpaddr1, t0
  CFG0(A_TOR << 8)
  addi s3, s0, 28
  ENTER_U(u_tor1)
1:
  EXPECTN(8, 3, 5, s3)
  /* empty TOR (lower bound above the upper): matches nothing */
  addi t0, s0, 32
  srli t0, t0, 2
  csrw pmpaddr0, t0
  srli t0, s0, 2
  csrw pmpaddr1, t0
  ENTER_U(u_tor1)
1:
  EXPECT_NONE(9)

  /* ---- lowest-numbered match wins ---- */
  /* entry 0 NA4 RW at s0, entry 1 NAPOT 64 bytes at s0 without permission */
  srli t0, s0, 2
  csrw pmpaddr0, t0
  ori t0, t0, 7
  csrw pmpaddr1, t0
  CFG0((A_NA4 | PR | PW) | (A_NAPOT << 8))
  addi s3, s0, 4
  ENTER_U(u_prio)
1:
  EXPECTN(10, 1, 5, s3)
  /* entry 0 NAPOT 64 bytes without permission, entry 1 NA4 RW at s0 */
  srli t0, s0, 2
  csrw pmpaddr1, t0
  ori t0, t0, 7
  csrw pmpaddr0, t0
  CFG0(A_NAPOT | ((A_NA4 | PR | PW) << 8))
  ENTER_U(u_prio)
1:
  EXPECTN(11, 2, 5, s3)

  /* ---- AMO, LR and SC ---- */
  srli t0, s0, 2
  csrw pmpaddr0, t0
  CFG0(A_NA4 | PR)
  ENTER_U(u_atomic)
1:
  EXPECTN(12, 2, 7, s0)
  CFG0(A_NA4)
  ENTER_U(u_lr)
1:
  EXPECTN(13, 1, 5, s0)

  /* ---- U mode with no matching entry: the first fetch faults ---- */
  csrw pmpcfg0, zero
  la ra, 1f
  ENTER_U(u_na4)
1:
  la t3, u_na4
  EXPECTN(14, 1, 1, t3)

  /* ---- fetches across granules and fetch blocks (denied granule: NA4 without X) ---- */
  la t0, xf1
  addi t0, t0, 4
  srli t0, t0, 2
  csrw pmpaddr0, t0
  CFG0(A_NA4 | PR | PW)
  la ra, 1f
  ENTER_U(xf1)
1:
  la t3, xf1_i
  addi t3, t3, 2
  EXPECTN(15, 1, 1, t3)
  la t0, xf2
  addi t0, t0, 8
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la ra, 1f
  ENTER_U(xf2)
1:
  la t3, xf2_i
  addi t3, t3, 2
  EXPECTN(16, 1, 1, t3)
  la t0, xf3
  addi t0, t0, 4
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la ra, 1f
  ENTER_U(xf3)
1:
  la t3, xf3_i
  EXPECTN(17, 1, 1, t3)
  /* the same code with the granule allowed runs to its ECALL */
  CFG0(0)
  ENTER_U(xf1)
1:
  EXPECT_NONE(18)

  /* ---- locked entries (last: a lock holds until reset) ---- */
  /* entry 2: locked TOR [s0 + 64, s0 + 72), R only; it locks pmpaddr1 too */
  addi t0, s0, 64
  srli s6, t0, 2
  csrw pmpaddr1, s6
  addi t0, s0, 72
  srli t0, t0, 2
  csrw pmpaddr2, t0
  CFG0((A_TOR | PR | PL) << 16)
  addi s3, s0, 68
  sw a1, 72(s0)
  lw a1, 64(s0)
  sw a1, 64(s0)
  sw a1, 68(s0)
  EXPECTN(22, 2, 7, s3)
  /* writes to the locked configuration byte and both addresses are ignored */
  csrw pmpaddr1, zero
  csrw pmpaddr2, zero
  csrr t1, pmpaddr1
  li a0, 23
  bne t1, s6, tb_exit
  li t0, 0x0f0f0f0f
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(24, t1, 0x0f890f0f)
  /* entry 1: locked NA4 without permission at s0 + 64 (its address is locked by entry 2):
   * applies to M mode and wins over entry 2 */
  li t0, BG | ((A_TOR | PR | PL) << 16) | ((A_NA4 | PL) << 8)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(25, t1, BG | ((A_TOR | PR | PL) << 16) | ((A_NA4 | PL) << 8))
  addi s3, s0, 64
  lw a1, 64(s0)
  EXPECTN(26, 1, 5, s3)
  amoadd.w a1, a2, (s3)
  EXPECTN(27, 1, 7, s3)
  cbo.clean (s3)
  EXPECTN(28, 1, 7, s3)
  lw a1, 72(s0)
  EXPECT_NONE(29)

  mv ra, s11
  li a0, 0
  ret

/* U-mode code: each block ends with ECALL (back to M mode after it). */
  .balign 4
u_na4:
  lw a1, 0(s0)
  sw a1, 0(s0)
  sw a1, 4(s0)
  lw a1, -4(s0)
  ecall
u_napot:
  lw a1, -4(s0)
  lw a1, 0(s0)
  lw a1, 0(s3)
  lw a1, 0(s4)
  ecall
u_napot0:
  lw a1, 0(s0)
  sw a1, 0(s0)
  ecall
u_tor0:
  lw a1, 12(s0)
  sw a1, 12(s0)
  sw a1, 16(s0)
  ecall
u_tor1:
  lw a1, -4(s0)
  lw a1, 0(s0)
  lw a1, 16(s0)
  lw a1, 28(s0)
  lw a1, 32(s0)
  ecall
u_prio:
  lw a1, 0(s0)
  lw a1, 4(s0)
  ecall
u_atomic:
  lr.w a1, (s0)
  amoadd.w a1, a2, (s0)
  sc.w a1, a2, (s0)
  ecall
u_lr:
  lr.w a1, (s0)
  ecall

/* Fetch-boundary code: xf1_i spans the two granules of a block, xf2_i two blocks, xf3_i is a
 * 16-bit instruction at the start of the second granule. */
  .option push
  .option norvc
  .balign 8
xf1:
  .half 0x0001 /* c.nop */
xf1_i:
  addi a1, a1, 1
  .half 0x0001 /* c.nop */
  ecall
  .balign 8
xf2:
  .half 0x0001 /* c.nop */
  .half 0x0001 /* c.nop */
  .half 0x0001 /* c.nop */
xf2_i:
  addi a1, a1, 1
  ecall
  .balign 8
xf3:
  .half 0x0001 /* c.nop */
  .half 0x0001 /* c.nop */
xf3_i:
  .half 0x0001 /* c.nop */
  ecall
  .option pop

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0, 0, 0

  .bss
  .balign AREA
d_area:
  .space AREA
