/* smepmp_mmwp.S: Smepmp mseccfg.MMWP and RLB without MML, directed. Entries 0 to 3 only.
 * Entry 0: the code below the code block (TOR from 0), entry 1: the data (4 KiB at tohost, R and
 * W), both unlocked; entry 2: an 8-byte data word after them, entry 3: the 16-byte code block, both varied.
 * Cases: MMWP set (sticky); M loads, stores and fetches that match no entry denied; M accesses
 * matching an unlocked entry still allowed whatever its R/W/X (MML = 0 rules), a locked entry
 * applied to M; U mode unchanged; RLB: locked entries rewritten while it is set, RLB set and
 * cleared freely while no entry is locked, then cleared with an entry locked: RLB stays 0 and
 * the locked entry ignores writes; without MML a locked executable rule is stored. Every retired
 * instruction is compared with the reference model. */
#include "ib_pmp_asm.h"

/* mseccfg (0x747) by number */
#define MMWP 0x2
#define RLB 0x4
#define E0_CODE (A_TOR | PR | PX)
#define E1_DATA ((A_NAPOT | PR | PW) << 8)

  .globl main
main:
  mv s11, ra
  la s1, snip_blk
  la s8, tohost
  li t0, 0x1000
  add s9, s8, t0 /* s9: DTCM word that no entry matches */
  addi s0, s9, 16 /* s0: the data word of entry 2, outside entry 1 */
  li t1, 0x5a5a0002
  sw t1, 0(s9)
  sw t1, 0(s0)

  srli t0, s1, 2
  csrw pmpaddr0, t0
  srli t0, s8, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr1, t0
  srli t0, s0, 2
  csrw pmpaddr2, t0
  srli t0, s1, 2
  ori t0, t0, 1
  csrw pmpaddr3, t0
  li t0, E0_CODE | E1_DATA
  csrw pmpcfg0, t0

  /* no match before MMWP: M allowed */
  lw a1, 0(s9)
  CHECK(1, a1, 0x5a5a0002)
  jal ra, m_snip
  EXPECT_NONE(2)

  /* ---- MMWP ---- */
  csrsi 0x747, MMWP
  csrr t1, 0x747
  CHECK(3, t1, MMWP)
  csrci 0x747, MMWP
  csrr t1, 0x747
  CHECK(4, t1, MMWP)
  lw a1, 0(s9)
  EXPECTN(5, 1, 5, s9)
  sw a1, 0(s9)
  EXPECTN(6, 1, 7, s9)
  jal ra, m_snip
  EXPECTN(7, 1, 1, s1)
  /* unlocked entries without permission: M bypasses them */
  li t0, E0_CODE | E1_DATA | (A_NAPOT << 16) | (A_NAPOT << 24)
  csrw pmpcfg0, t0
  lw a1, 0(s0)
  sw a1, 0(s0)
  jal ra, m_snip
  EXPECT_NONE(8)
  /* ... and U mode is checked (also where no entry matches) */
  ENTER_U(u_ld)
1:
  EXPECTN(9, 1, 5, s0)
  ENTER_U(u_ld9)
1:
  EXPECTN(26, 1, 5, s9)
  addi s2, s1, 8
  ENTER_U(u_snip)
1:
  EXPECTN(10, 1, 1, s2)

  /* ---- RLB without locks: free ---- */
  csrsi 0x747, RLB
  csrr t1, 0x747
  CHECK(11, t1, MMWP | RLB)
  csrci 0x747, RLB
  csrr t1, 0x747
  CHECK(12, t1, MMWP)
  csrsi 0x747, RLB
  /* locked entries (RLB set): entry 2 R only, entry 3 X only, applied to M */
  li t0, E0_CODE | E1_DATA | ((PL | A_NAPOT | PR) << 16) | ((PL | A_NAPOT | PX) << 24)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li a0, 13
  bne t1, t0, tb_exit
  lw a1, 0(s0)
  EXPECT_NONE(14)
  sw a1, 0(s0)
  EXPECTN(15, 1, 7, s0)
  jal ra, m_snip
  EXPECT_NONE(16)
  /* RLB set: the locked entries are rewritten (entry 3 without X, pmpaddr2 moved and back) */
  li t0, E0_CODE | E1_DATA | ((PL | A_NAPOT | PR) << 16) | ((PL | A_NAPOT | PR) << 24)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li a0, 17
  bne t1, t0, tb_exit
  jal ra, m_snip
  EXPECTN(18, 1, 1, s1)
  csrw pmpaddr2, zero
  csrr t1, pmpaddr2
  CHECK(19, t1, 0)
  srli t0, s0, 2
  csrw pmpaddr2, t0
  /* RLB cleared with entries locked: it stays 0 and the locked entries ignore writes */
  csrci 0x747, RLB
  csrr t1, 0x747
  CHECK(20, t1, MMWP)
  csrsi 0x747, RLB
  csrr t1, 0x747
  CHECK(21, t1, MMWP)
  li t0, E0_CODE | E1_DATA
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li t0, E0_CODE | E1_DATA | ((PL | A_NAPOT | PR) << 16) | ((PL | A_NAPOT | PR) << 24)
  li a0, 22
  bne t1, t0, tb_exit
  csrr s3, pmpaddr2
  csrw pmpaddr2, zero
  csrr t1, pmpaddr2
  li a0, 23
  bne t1, s3, tb_exit
  /* without MML a locked executable rule is stored (entry 1 as L, R, W, X) */
  li t0, E0_CODE | ((PL | A_NAPOT | PR | PW | PX) << 8)
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li t0, E0_CODE | ((PL | A_NAPOT | PR | PW | PX) << 8) | ((PL | A_NAPOT | PR) << 16)
  li t2, (PL | A_NAPOT | PR) << 24
  or t0, t0, t2
  li a0, 24
  bne t1, t0, tb_exit
  lw a1, 0(s9)
  EXPECTN(25, 1, 5, s9)

  li a0, 0
  mv ra, s11
  ret

u_ld:
  lw a1, 0(s0)
  ecall
u_ld9:
  lw a1, 0(s9)
  ecall

/* Code block of entry 3 (16 bytes, the last code of the program: entry 0 ends here). */
  .balign 16 /* before norvc: the assembler reserves the padding of 16-bit code */
  .option push
  .option norvc
snip_blk:
m_snip:
  addi a1, a1, 1
  ret
u_snip:
  addi a1, a1, 1
  ecall
  .option pop

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0, 0, 0
