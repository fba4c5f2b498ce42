/* smepmp.S: Smepmp (mseccfg MML, MMWP, RLB), directed. Entries 0 to 3 only (the channel
 * configuration has four). Cases: mseccfg and mseccfgh read and write, RLB free while no entry
 * is locked; with RLB set, the code entry (2) and the data entry (3) locked as M-mode rules and
 * MML set (sticky); then every L/R/W/X encoding on entry 0 (an 8-byte data word) and entry 1
 * (a 16-byte code block) with load, store and fetch in M and in U mode, each checked against
 * the truth table of the Smepmp specification (table below, per encoding: M R/W/X, U R/W/X);
 * with no matching entry under MML: M loads and stores allowed, M and U fetch denied; MMWP set
 * (sticky): M loads and stores with no match denied; RLB cleared with locked entries: RLB
 * stays 0, locked entries ignore writes, and an executable M-mode rule or a locked shared-code
 * rule is refused while other bytes are stored. Every retired instruction is compared with the
 * reference model; the checks below follow the PMP chapter and the Smepmp specification. */
#include "ib_pmp_asm.h"

/* mseccfg (0x747) and mseccfgh (0x757) by number */
#define MML 0x1
#define MMWP 0x2
#define RLB 0x4
/* Entry 2: code (the 256 MiB around _start), entry 3: data (4 KiB at tohost), in pmpcfg0 */
#define E2_MRX ((PL | A_NAPOT | PR | PX) << 16)
#define E2_SHX ((PL | A_NAPOT | PW | PX) << 16) /* locked shared code: M RX, U X */
#define E2_TOR ((PL | A_TOR | PW | PX) << 16)
#define E3_MRW ((PL | A_NAPOT | PR | PW) << 24)
/* Expected permissions per encoding */
#define MR 0x01
#define MW 0x02
#define MX 0x04
#define UR 0x08
#define UW 0x10
#define UX 0x20

/* One trap with cause and mtval treg when permission bit `bit` of s6 is clear, none when set. */
#define CHKP(n, bit, cause, treg) \
  andi t3, s6, bit;               \
  bnez t3, 97f;                   \
  EXPECTN(n, 1, cause, treg);     \
  j 98f;                          \
97:                               \
  EXPECT_NONE(n);                 \
98:

  .globl main
main:
  mv s11, ra
  la s0, d_area
  la s1, snip_blk
  la s8, tohost
  li t0, 0x1000
  add s9, s8, t0 /* s9: DTCM word that no entry matches */

  /* ---- mseccfg before any lock: RLB free, mseccfgh zero ---- */
  csrr t1, 0x747
  CHECK(1, t1, 0)
  csrw 0x747, RLB
  csrr t1, 0x747
  CHECK(2, t1, RLB)
  csrw 0x747, zero
  csrr t1, 0x747
  CHECK(3, t1, 0)
  li t0, -1
  csrw 0x757, t0
  csrr t1, 0x757
  CHECK(4, t1, 0)
  /* MML = 0: R = 0 with W = 1 stays reserved */
  csrw pmpcfg0, (A_NA4 | PW)
  csrr t1, pmpcfg0
  CHECK(5, t1, A_NA4)
  csrw pmpcfg0, zero

  /* ---- RLB, then the code and data entries locked as M-mode rules, then MML ---- */
  csrw 0x747, RLB
  la t0, _start
  li t1, 0xf0000000
  and t0, t0, t1
  srli s10, t0, 2 /* s10: pmpaddr of the code base */
  li t1, 0x01ffffff
  or t0, s10, t1
  csrw pmpaddr2, t0
  srli t0, s8, 2
  ori t0, t0, 0x1ff /* 4 KiB */
  csrw pmpaddr3, t0
  srli t0, s0, 2 /* entry 0: the 8-byte word pair at d_area */
  csrw pmpaddr0, t0
  srli t0, s1, 2
  ori t0, t0, 1 /* entry 1: the 16-byte code block */
  csrw pmpaddr1, t0
  li t0, E2_MRX | E3_MRW
  csrw pmpcfg0, t0
  csrs 0x747, MML
  csrr t1, 0x747
  CHECK(6, t1, MML | RLB)
  /* MML is sticky */
  csrc 0x747, MML
  csrr t1, 0x747
  CHECK(7, t1, MML | RLB)
  /* Code as a locked shared-code region (R = 0, W = 1 stored under MML; RLB allows it) */
  li t0, E2_SHX | E3_MRW
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(8, t1, E2_SHX | E3_MRW)

  /* ---- every encoding c = L R W X on entries 0 and 1 ---- */
  li s7, 0
10:
  /* configuration byte of c */
  li s5, A_NAPOT
  andi t0, s7, 8
  beqz t0, 11f
  ori s5, s5, PL
11:
  andi t0, s7, 4
  beqz t0, 12f
  ori s5, s5, PR
12:
  andi t0, s7, 2
  beqz t0, 13f
  ori s5, s5, PW
13:
  andi t0, s7, 1
  beqz t0, 14f
  ori s5, s5, PX
14:
  slli t0, s5, 8
  or t0, t0, s5
  li t1, E2_SHX | E3_MRW
  or t0, t0, t1
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  li a0, 9
  bne t1, t0, tb_exit
  la t0, mml_table
  add t0, t0, s7
  lbu s6, 0(t0)
  /* M mode */
  lw a1, 0(s0)
  CHKP(10, MR, 5, s0)
  sw a1, 0(s0)
  CHKP(11, MW, 7, s0)
  jal ra, m_snip
  CHKP(12, MX, 1, s1)
  /* U mode */
  ENTER_U(u_ld)
1:
  CHKP(13, UR, 5, s0)
  ENTER_U(u_st)
1:
  CHKP(14, UW, 7, s0)
  addi s2, s1, 8
  ENTER_U(u_snip)
1:
  CHKP(15, UX, 1, s2)
  addi s7, s7, 1
  li t0, 16
  bltu s7, t0, 10b

  /* ---- no matching entry under MML: M data allowed, fetch denied in both modes. Entry 2 as
   * TOR from the code base up to the code block: entries 0 and 1 off, pmpaddr1 (the lower
   * bound) written while entry 2 is not TOR, entry 2 made TOR over the 256 MiB, then its top
   * lowered to the code block, so the running code stays executable at every step. ---- */
  li t0, E2_SHX | E3_MRW
  csrw pmpcfg0, t0
  csrw pmpaddr1, s10
  li t0, E2_TOR | E3_MRW
  csrw pmpcfg0, t0
  srli t0, s1, 2
  csrw pmpaddr2, t0
  li t1, 0x5a5a0001
  sw t1, 0(s9)
  lw a1, 0(s9)
  CHECK(20, a1, 0x5a5a0001)
  EXPECT_NONE(21)
  jal ra, m_snip
  EXPECTN(22, 1, 1, s1)
  addi s2, s1, 8
  ENTER_U(u_snip)
1:
  EXPECTN(23, 1, 1, s2)

  /* ---- MMWP: M data with no match denied; sticky ---- */
  csrs 0x747, MMWP
  csrr t1, 0x747
  CHECK(24, t1, MML | MMWP | RLB)
  lw a1, 0(s9)
  EXPECTN(25, 1, 5, s9)
  sw a1, 0(s9)
  EXPECTN(26, 1, 7, s9)
  csrc 0x747, MML | MMWP
  csrr t1, 0x747
  CHECK(27, t1, MML | MMWP | RLB)
  /* matched data still allowed */
  lw a1, 0(s0)
  EXPECT_NONE(28)

  /* ---- RLB cleared with entries locked: it stays 0 ---- */
  csrc 0x747, RLB
  csrr t1, 0x747
  CHECK(30, t1, MML | MMWP)
  csrs 0x747, RLB
  csrr t1, 0x747
  CHECK(31, t1, MML | MMWP)
  /* locked entries ignore writes */
  csrr s3, pmpaddr3
  csrw pmpaddr3, zero
  csrr t1, pmpaddr3
  li a0, 32
  bne t1, s3, tb_exit
  csrr s3, pmpaddr1 /* below a locked TOR entry */
  csrw pmpaddr1, zero
  csrr t1, pmpaddr1
  li a0, 33
  bne t1, s3, tb_exit
  li t0, E2_MRX | E3_MRW
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(34, t1, E2_TOR | E3_MRW)
  /* refused: M-mode rules with X (1001, 1101) and locked shared code (1010, 1011) */
  li t0, E2_TOR | E3_MRW | PL | A_NAPOT | PX
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(35, t1, E2_TOR | E3_MRW)
  li t0, E2_TOR | E3_MRW | PL | A_NAPOT | PR | PX
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(36, t1, E2_TOR | E3_MRW)
  li t0, E2_TOR | E3_MRW | PL | A_NAPOT | PW
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(37, t1, E2_TOR | E3_MRW)
  li t0, E2_TOR | E3_MRW | PL | A_NAPOT | PW | PX
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(38, t1, E2_TOR | E3_MRW)
  /* accepted: a U-mode rule with X, then the locked shared data region (read-only for both) */
  li t0, E2_TOR | E3_MRW | A_NAPOT | PX
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(39, t1, E2_TOR | E3_MRW | A_NAPOT | PX)
  li t0, E2_TOR | E3_MRW | PL | A_NAPOT | PR | PW | PX
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(40, t1, E2_TOR | E3_MRW | PL | A_NAPOT | PR | PW | PX)
  lw a1, 0(s0)
  EXPECT_NONE(41)
  sw a1, 0(s0)
  EXPECTN(42, 1, 7, s0)
  /* now locked too: a later write is ignored */
  li t0, E2_TOR | E3_MRW
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK(43, t1, E2_TOR | E3_MRW | PL | A_NAPOT | PR | PW | PX)

  li a0, 0
  mv ra, s11
  ret

/* U-mode data accesses */
u_ld:
  lw a1, 0(s0)
  ecall
u_st:
  sw a1, 0(s0)
  ecall

/* Code block of entry 1 (16 bytes, the last code of the program: the TOR case above ends
 * entry 2 here). m_snip is called from M mode, u_snip entered in U mode. */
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

  .section .rodata
/* Smepmp specification, truth table with mseccfg.MML set, indexed by L R W X */
mml_table:
  .byte 0                  /* 0000 inaccessible */
  .byte UX                 /* 0001 U execute-only */
  .byte MR | MW | UR       /* 0010 shared data: M read/write, U read-only */
  .byte MR | MW | UR | UW  /* 0011 shared data: read/write for both */
  .byte UR                 /* 0100 U read-only */
  .byte UR | UX            /* 0101 U read/execute */
  .byte UR | UW            /* 0110 U read/write */
  .byte UR | UW | UX       /* 0111 U read/write/execute */
  .byte 0                  /* 1000 locked inaccessible */
  .byte MX                 /* 1001 M execute-only */
  .byte MX | UX            /* 1010 locked shared code: execute-only for both */
  .byte MR | MX | UX       /* 1011 locked shared code: M read/execute, U execute-only */
  .byte MR                 /* 1100 M read-only */
  .byte MR | MX            /* 1101 M read/execute */
  .byte MR | MW            /* 1110 M read/write */
  .byte MR | UR            /* 1111 locked shared data: read-only for both */

  .data
  .balign 4
trap_rec:
  .word 0, 0, 0, 0, 0

  .bss
  .balign 8
d_area:
  .space 16
