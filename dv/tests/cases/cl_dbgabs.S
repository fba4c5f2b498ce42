/* cl_dbgabs.S: the program side of the cluster's abstract-write completion test (the bench's
 * ib_cl_dbg_abs halts both cores through the debug APB port and writes through core 0's abstract
 * commands, then reads through core 1's). Both cores run P turns of coherent traffic (an
 * amoadd.w on a shared counter, a load of the other core's line, a store of a unique value to
 * its own); core 1 stores 0x1a5a0001 to word 0 of cl_abs_mod and fences (the line Modified in
 * core 1); after a barrier both store 1 to cl_abs_ready and wait in a loop (cl_abs_wait) until
 * their DTCM word cl_abs_go is not 0 (the bench writes it through each core's abstract command
 * before the resume). Then P more turns, a barrier, and the shared counter must be 4P (check 1).
 * No core loads the lines cl_abs_mod, cl_abs_miss and cl_abs_nc after the bench's writes (the
 * coherence checker sees only retired accesses). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define P 20

  .text
  .globl main
main:
  CL_INIT
  la s4, shared_cnt
  la s5, line0
  la s6, line1
  beqz s11, 1f
  la s5, line1
  la s6, line0
1:
  call turns
  beqz s11, 2f
  la t0, cl_abs_mod
  li t1, 0x1a5a0001
  sw t1, 0(t0)
  fence rw, rw
2:
  li s7, 1
  CL_BARRIER(s7)
  la s1, cl_abs_ready
  li t0, 1
  sw t0, 0(s1)
  la t1, cl_abs_go
  .globl cl_abs_wait
cl_abs_wait:
  lw t0, 0(t1)
  beqz t0, cl_abs_wait
  call turns
  li s7, 2
  CL_BARRIER(s7)
  lw t0, 0(s4)
  li t1, 4 * P
  beq t0, t1, 3f
  FAIL(1)
3:
  PASS

/* turns: P turns of traffic (uses t0, s3, gp). */
turns:
  li s3, P
1:
  cl_traffic_step
  CL_DELAY(3)
  addi s3, s3, -1
  bnez s3, 1b
  ret

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(shared_cnt)
  CL_LINE(line0)
  CL_LINE(line1)
  CL_LINE(cl_abs_mod)
  CL_LINE(cl_abs_miss)
  CL_LINE(cl_abs_nc)

  .bss
  .balign 4
  .globl cl_abs_ready
cl_abs_ready:
  .space 4
  .globl cl_abs_go
cl_abs_go:
  .space 4
