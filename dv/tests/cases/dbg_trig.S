/* dbg_trig.S: program of the trigger test (dbg_trigger). It stops at the EBREAKs dbg_sync1 ..
 * dbg_sync5, where the test (with DCTRL.EBREAKM set) sets the triggers for the next segment and
 * moves DPC past the EBREAK. The trap handler counts breakpoint, misaligned-load and load
 * access-fault exceptions in s11 and skips the instruction (2 or 4 bytes); an ECALL from U-mode
 * returns to M-mode after it. The reference model checks every record, the triggers' included.
 *   seg1: execute triggers on single instructions and on slot 0 and slot 1 of ALU pairs
 *   seg2: load and store triggers, one on a misaligned and one on an unmapped load
 *   seg3: mask match on a 32-byte block, execute and load ranges (chained triggers)
 *   seg4: M and U enables: tr_sub called in M-mode and in U-mode
 *   seg5: the test's abstract access at a trigger's address while halted; a chain of an execute
 *         trigger on t_mix_ld and a load trigger on the address it loads (never fires)
 * Without the debugger the first EBREAK traps to the handler and the program ends with 0. */
#include "ib_tb_asm.h"

#define SYNC(n)      \
  .globl dbg_sync##n; \
dbg_sync##n:         \
  ebreak

#define ALU8         \
  addi a5, a5, 1;    \
  addi a6, a6, 2;    \
  addi a7, a7, 3;    \
  addi t5, t5, 4;    \
  addi a5, a5, 5;    \
  addi a6, a6, 6;    \
  addi a7, a7, 7;    \
  addi t5, t5, 8

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  la s3, trig_buf
  li s4, 0x30000000
  li s11, 0
  /* PMP entry 0: NAPOT over everything with R, W, X, so that U-mode may run */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  SYNC(1)
  ALU8
  .globl t_exec0
t_exec0:
  addi a1, a1, 1
  .globl t_exec1
t_exec1:
  addi a2, a2, 1
  ALU8
  .balign 8
  .globl t_pair0
t_pair0:
  addi a3, a3, 1
  .globl t_pair1
t_pair1:
  addi a4, a4, 1
  ALU8
  .balign 8
  .globl t_pair2
t_pair2:
  addi a3, a3, 1
  .globl t_pair3
t_pair3:
  addi a4, a4, 1
  ALU8
  .balign 8
  .globl t_pair4
t_pair4:
  addi a3, a3, 1
  .globl t_pair5
t_pair5:
  lw t0, 0(s3)
  ALU8

  SYNC(2)
  .globl t_ld0
t_ld0:
  lw t0, 0(s3)
  li t1, 0x1234
  .globl t_st0
t_st0:
  sw t1, 4(s3)
  lw t2, 4(s3)
  .globl t_mis
t_mis:
  lw t2, 10(s3)
  .globl t_af
t_af:
  lw t3, 0(s4)
  sh t1, 8(s3)
  lbu t2, 8(s3)

  SYNC(3)
  lw t0, 32(s3)
  lw t1, 60(s3)
  lw t2, 64(s3)
  sb t2, 33(s3)
  .globl t_rng_lo
t_rng_lo:
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  .globl t_rng_hi
t_rng_hi:
  addi a4, a4, 1
  lw t0, 64(s3)
  .globl t_ld68
t_ld68:
  lw t1, 68(s3)
  .globl t_ld72
t_ld72:
  lw t2, 72(s3)

  SYNC(4)
  call tr_sub
  /* to U-mode at u_code: MPP = U, mepc = u_code */
  li t0, 0x1800
  csrc mstatus, t0
  la t0, u_code
  csrw mepc, t0
  mret
u_code:
  call tr_sub
  ecall
  /* back in M-mode */
  SYNC(5)
  .globl t_mix_ld
t_mix_ld:
  lw t0, 0(s3)
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 4
  .globl tr_sub
tr_sub:
  nop
  .globl tr_sub_ld
tr_sub_ld:
  lw t0, 80(s3)
  ret

/* Trap handler: breakpoint, misaligned load and load access fault: count, skip; ECALL from
 * U-mode: back to M-mode after it; anything else ends the program with 0x100 + mcause. */
  .balign 4
  .globl trap_vector
trap_vector:
  csrr t6, mcause
  addi t6, t6, -8
  beqz t6, 3f
  addi t6, t6, 8 - 3
  beqz t6, 1f
  addi t6, t6, 3 - 4
  beqz t6, 1f
  addi t6, t6, 4 - 5
  beqz t6, 1f
  csrr a0, mcause
  addi a0, a0, 0x100
  j tb_exit
1:
  addi s11, s11, 1
  csrr t6, mepc
  lhu s10, 0(t6)
  andi s10, s10, 3
  addi s10, s10, -3
  bnez s10, 2f
  addi t6, t6, 2
2:
  addi t6, t6, 2
  csrw mepc, t6
  mret
3:
  li t6, 0x1800
  csrs mstatus, t6
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  .data
  .balign 64
  .globl trig_buf
trig_buf:
  .space 128
