/* ib_tb_asm.h: macros of the assembly test programs.
 *   CHECK(n, reg, value)  fails with exit code n when reg differs from value (uses t6)
 *   FAIL(n)               ends the program with exit code n
 *   PASS                  ends the program with exit code 0
 *   RESULT(i, reg)        stores reg to result word i (uses t6)
 *   TRAP_RECORD_SKIP4(rec) a trap handler: counts the trap in word 0 of rec, stores mcause in
 *                         word 1 and mtval in word 2, returns past a 4-byte instruction (uses
 *                         t4, t5: the programs that use it keep nothing there)
 * Check n is numbered per program so that the failing check can be found. */
#ifndef IB_TB_ASM_H
#define IB_TB_ASM_H

#define CHECK(n, reg, value) \
  li t6, value;              \
  beq reg, t6, 99f;          \
  li a0, n;                  \
  j tb_exit;                 \
99:

#define FAIL(n) \
  li a0, n;     \
  j tb_exit

#define PASS \
  li a0, 0;  \
  j tb_exit

#define RESULT(i, reg) \
  la t6, tb_result;    \
  sw reg, (4 * (i))(t6)

#define TRAP_RECORD_SKIP4(rec) \
  la t5, rec;                  \
  lw t4, 0(t5);                \
  addi t4, t4, 1;              \
  sw t4, 0(t5);                \
  csrr t4, mcause;             \
  sw t4, 4(t5);                \
  csrr t4, mtval;              \
  sw t4, 8(t5);                \
  csrr t4, mepc;               \
  addi t4, t4, 4;              \
  csrw mepc, t4;               \
  mret

#endif
