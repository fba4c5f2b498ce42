/* ib_pmp_asm.h: the frame of the PMP programs (pmp.S, pmp_mprv.S): permission and address-mode
 * bits of pmpcfg, the data area's size, the checks of the trap record, the entry into U mode,
 * and the trap vector itself (code: include this file once, before main).
 *   EXPECTN(n, cnt, cause, treg)  exactly cnt traps since the last check, the last with cause
 *                                 and mtval = treg; else exit code n
 *   EXPECT_NONE(n)                no trap since the last check
 *   ENTER_U(lbl)                  U mode at lbl; ECALL or a fetch fault returns to label 1 after
 *   CFG0(c0)                      pmpcfg0 = entry 0 byte c0 and the background entry 3 */
#ifndef IB_PMP_ASM_H
#define IB_PMP_ASM_H

#include "ib_tb_asm.h"

#define PR 0x01
#define PW 0x02
#define PX 0x04
#define A_TOR 0x08
#define A_NA4 0x10
#define A_NAPOT 0x18
#define PL 0x80
/* Background entry 3 in pmpcfg0 */
#define BG ((A_NAPOT | PR | PW | PX) << 24)

#ifdef IB_TB_SMALL_TCM
#define AREA 2048
#define AREA_LOG2 11
#else
#define AREA 4096
#define AREA_LOG2 12
#endif

/* Exactly cnt traps since the last check, the last with cause and mtval = treg. */
#define EXPECTN(n, cnt, cause, treg) \
  la t5, trap_rec;                   \
  lw t4, 0(t5);                      \
  CHECK(n, t4, cnt);                 \
  sw zero, 0(t5);                    \
  lw t4, 4(t5);                      \
  CHECK(n, t4, cause);               \
  lw t4, 8(t5);                      \
  li a0, n;                          \
  bne t4, treg, tb_exit

#define EXPECT_NONE(n) \
  la t5, trap_rec;     \
  lw t4, 0(t5);        \
  CHECK(n, t4, 0)

/* Enter U mode at label lbl; the code there ends with ECALL. ECALL and a fetch fault return to
 * M mode at ra: the local label 1 that follows the macro. */
#define ENTER_U(lbl) \
  la ra, 1f;         \
  la t0, lbl;        \
  csrw mepc, t0;     \
  li t0, 0x1800;     \
  csrc mstatus, t0;  \
  mret

/* pmpcfg0 with entry 0 byte c0 and the background entry 3 */
#define CFG0(c0) \
  li t0, BG | (c0); \
  csrw pmpcfg0, t0

  .text
  .globl trap_vector
  .balign 4
/* ECALL from U mode (not counted) and a fetch fault return to M mode at ra; any other trap
 * returns to the mode it came from, after the trapping instruction. */
trap_vector:
  csrw mscratch, t0
  la t0, trap_rec
  sw t1, 16(t0)
  csrr t1, mcause
  addi t1, t1, -8
  beqz t1, fetch_fault
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t1, mcause
  sw t1, 4(t0)
  csrr t1, mtval
  sw t1, 8(t0)
  csrr t1, mcause
  li t0, 1
  beq t1, t0, fetch_fault
  csrr t1, mepc
  lhu t0, 0(t1)
  andi t0, t0, 3
  addi t1, t1, 2
  li t6, 3
  bne t0, t6, 2f
  addi t1, t1, 2
2:
  csrw mepc, t1
  j 3f
fetch_fault:
  li t1, 0x1800
  csrs mstatus, t1
  csrw mepc, ra
3:
  la t0, trap_rec
  lw t1, 16(t0)
  csrr t0, mscratch
  mret

#endif
