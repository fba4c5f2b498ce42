/* ic_evict.S: code larger than the I-cache and more lines of one set than it has ways (test
 * ic_evict, code in AXI memory). Phases, marked in result word 50 for the test class, which
 * counts the line fills on the instruction master in each:
 *   1..2  first pass of cap_block, straight-line code twice the cache size
 *   2..3  second pass: at most the cache's lines can still be held, the rest is fetched again
 *   4..5  16 rounds of calls of WAYS functions placed one way size apart (one set): no fill
 *   6..7  16 rounds of WAYS + 1 such functions: at least one fill per round
 *   8..10 after FENCE.I (every way invalid, pseudo-LRU bits zero) WAYS functions fill the set's
 *         ways, then A = conf<WAYS> and B = conf<WAYS+1> miss in turn (marker 8 between, 9
 *         after B) and A is called again (marker 10 after): the pseudo-LRU points away from the
 *         way filled last, so B does not evict A and the second A reads nothing
 * The results are checked here (instruction counts) and by the model on every instruction.
 * The main code stays below CONF_OFF, so it shares no set with the functions. */
#include "ib_tb_asm.h"
#include "ib_ic_asm.h"

#ifdef IB_TB_SMALL_TCM
/* channel: 4 KiB, 2 ways of 2 KiB */
#define WAY       2048
#define CAP_INSNS 2048
#define CONF_OFF  0x600
#define CONF_CALLS call conf0; call conf1
#define CONF_EXTRA call conf2
#define CONF_B     call conf3
#else
/* ftl: 32 KiB, 4 ways of 8 KiB */
#define WAY       8192
#define CAP_INSNS 16384
#define CONF_OFF  0x800
#define CONF_CALLS call conf0; call conf1; call conf2; call conf3
#define CONF_EXTRA call conf4
#define CONF_B     call conf5
#endif

  .text
  .globl main
main:
  /* capacity */
  li s1, 0
  MARK(1)
  call cap_block
  MARK(2)
  call cap_block
  MARK(3)
  li t1, 2 * CAP_INSNS
  li a0, 1
  bne s1, t1, tb_exit
  /* WAYS lines of one set: warm them, then only hits */
  li a1, 0
  CONF_CALLS
  MARK(4)
  li s0, 16
1:
  CONF_CALLS
  addi s0, s0, -1
  bnez s0, 1b
  MARK(5)
  /* WAYS + 1 lines of one set */
  MARK(6)
  li s0, 16
2:
  CONF_CALLS
  CONF_EXTRA
  addi s0, s0, -1
  bnez s0, 2b
  MARK(7)
  /* A, B, A after an invalidate-all */
  fence.i
  CONF_CALLS
  CONF_EXTRA
  MARK(8)
  CONF_B
  MARK(9)
  CONF_EXTRA
  MARK(10)
  mv s2, a1
  PASS

  .globl main_end
main_end:

  IC_TRAP_HANDLER

/* conf<k>: one line each, at the same offset CONF_OFF in consecutive ways */
#define CONF_FN(k)   \
  .balign WAY;       \
  .skip CONF_OFF;    \
  .globl conf##k;    \
conf##k:             \
  addi a1, a1, 1;    \
  ret

  .section .text.conf, "ax"
  CONF_FN(0)
  CONF_FN(1)
  CONF_FN(2)
  CONF_FN(3)
#ifndef IB_TB_SMALL_TCM
  CONF_FN(4)
  CONF_FN(5)
#endif

/* cap_block: CAP_INSNS additions to s1, then return */
  .section .text.cap, "ax"
  .balign 64
  .globl cap_block
cap_block:
  .option push
  .option norvc
  .rept CAP_INSNS
  addi s1, s1, 1
  .endr
  .option pop
  ret
  .globl cap_block_end
cap_block_end:

  IC_TRAP_DATA
