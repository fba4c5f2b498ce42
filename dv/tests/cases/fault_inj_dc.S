/* fault_inj_dc.S: the fault collector's D-cache injection registers (run by the
 * fault_inj_dc test, which places a jump to nmi_entry at the NMI vector, initializes the
 * AXI-memory area DC_BASE and fills dc_table with three flip masks: one data bit, one check bit,
 * two data bits). Lines at DC_BASE + 0x3000 + 0x100 i.
 *   1..3  DC_ARM: a line is loaded (clean, resident), INJ_MASK_LO/HI and INJ_CTRL.DC_ARM, then a
 *         word store that hits it (the next D-cache data word written takes the flip; the line
 *         becomes dirty), INJ_CTRL reads 0 again; a load of the word: one flip, the stored value
 *         (corrected); two flips, a precise load access fault (mtval = the word) and the NMI of
 *         the fatal class (dirty line)
 *   4     DC_TAG_ARM, a load miss (the allocation writes the tag with the wrong parity bit),
 *         INJ_CTRL reads 0; a second load of the line finds the parity error on the clean line:
 *         invalidated and refetched, the right value
 *   5     DC_TAG_ARM, a store miss (the line is allocated dirty with the wrong tag parity); a load
 *         of the line finds the error on the dirty line: invalidated (the store is lost), fatal,
 *         NMI; the load gets the word from memory
 * The records are popped after each case (the test checks them in the fault model's log). */
#include "ib_fault_asm.h"
#include "ib_dc_asm.h"

#define TB (DC_BASE + 0x3000)

  .text
  FAULT_TRAP_HANDLER
  FAULT_NMI_HANDLER

/* Data injection case k (table entry k, line TB + 0x100 k), dbl: two flips (the first NMI). */
#define DATA_CASE(code, k, dbl)  \
  li a1, TB + 0x100 * (k);       \
  lw t0, 0(a1);                  \
  la t0, dc_table;               \
  li t6, FLT_BASE;               \
  lw t1, (8 * (k))(t0);          \
  sw t1, FLT_INJ_MASK_LO(t6);    \
  lw t1, (8 * (k) + 4)(t0);      \
  sw t1, FLT_INJ_MASK_HI(t6);    \
  li t1, 4;                      \
  li a5, 0x77770000 + (k);       \
  sw t1, FLT_INJ_CTRL(t6);       \
  sw a5, 8(a1);                  \
  WAIT_INJ_DONE(code);           \
  lw t1, 8(a1);                  \
  li t0, dbl;                    \
  bnez t0, 3f;                   \
  beq t1, a5, 4f;                \
  FEXIT(code + 1);               \
3:                               \
  addi s5, s5, 1;                \
  WAIT_NMI(code + 2, 1);         \
  lw t3, 4(s1);                  \
  FCHECK(code + 3, t3, 5);       \
  lw t3, 8(s1);                  \
  addi t1, a1, 8;                \
  beq t3, t1, 4f;                \
  FEXIT(code + 4);               \
4:                               \
  lw t3, 0(s1);                  \
  beq t3, s5, 5f;                \
  FEXIT(code + 5);               \
5:                               \
  DRAIN_LOG

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  la s1, trap_rec
  la s2, nmi_rec
  li s5, 0            /* traps */

  DATA_CASE(10, 0, 0)
  DATA_CASE(20, 1, 0)
  DATA_CASE(30, 2, 1)

  /* 4: tag parity on a clean line */
  FLT_WR(FLT_INJ_CTRL, 0x10)
  li a1, TB + 0x300
  lw t0, 0(a1)
  FCHECK(40, t0, 0x50003300)
  WAIT_INJ_DONE(41)
  lw t0, 4(a1)
  FCHECK(42, t0, 0x50003304)
  lw t3, 0(s2)
  FCHECK(43, t3, 1)
  DRAIN_LOG

  /* 5: tag parity on a dirty line */
  FLT_WR(FLT_INJ_CTRL, 0x10)
  li a1, TB + 0x400
  li t0, 0x5555
  sw t0, 0(a1)
  WAIT_INJ_DONE(50)
  lw t0, 4(a1)
  FCHECK(51, t0, 0x50003404)
  WAIT_NMI(52, 2)
  lw t3, 4(s2)
  FCHECK(53, t3, 0x4)
  lw t3, 0(s1)
  FCHECK(54, t3, 1)
  DRAIN_LOG
  FEXIT(0)

  FAULT_EXIT_CODE

  .data
  .balign 8
  .globl dc_table
dc_table:
  .space 24

  FAULT_RECORDS
