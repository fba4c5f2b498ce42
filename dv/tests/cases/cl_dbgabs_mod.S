/* cl_dbgabs_mod.S: the program side of the cluster's abstract commands behind a load miss (the
 * bench's ib_cl_dbg_absmod halts core 0 in its load loop through the debug APB port, runs
 * abstract commands on it, resumes it, many times). Core 1 stores 0x1a5a0002 to word 1 of
 * cl_absm_mod once, then stores unique values to word 0 of that line in a loop (each store
 * takes the line Modified from core 0) until the shared word cl_absm_stop is not 0. Core 0 sets
 * mscratch, stores 1 to its DTCM word cl_absm_ready and runs the loop cl_absm_loop until its
 * DTCM word cl_absm_go is not 0 (the bench writes it through core 0's abstract command before
 * the last resume): a load of word 1 of cl_absm_mod (a miss whenever core 1 has taken the line,
 * answered by the L2 after its snoop of core 1), a load of the next line of cl_absm_buf (a miss
 * to memory the first time round), mscratch = the buffer pointer (s2). Word 1 must read
 * 0x1a5a0002 (check 1). Then core 0 stores 1 to cl_absm_stop; after a barrier both exit. No
 * core accesses the lines cl_absm_wr, which only the bench's abstract commands write and read
 * (the coherence checker sees only retired accesses). */
#include "ib_tb_asm.h"
#include "cl_asm.h"

#define NBUF 512
#define NWR 128

  .text
  .globl main
main:
  CL_INIT
  la s1, cl_absm_mod
  la s4, cl_absm_stop
  beqz s11, core0
  li t0, 0x1a5a0002
  sw t0, 4(s1)
  li s7, 1
  CL_BARRIER(s7)
  la s1, cl_absm_ready
  li t0, 1
  sw t0, 0(s1)
  la s1, cl_absm_mod
  li gp, 0
  .globl cl_absm_loop1
cl_absm_loop1:
  addi gp, gp, 1
  slli t0, s11, 31
  or t0, t0, gp
  sw t0, 0(s1)
  CL_DELAY(15)
  lw t0, 0(s4)
  beqz t0, cl_absm_loop1
  .globl cl_absm_loop1_end
cl_absm_loop1_end:
  j finish

core0:
  li s7, 1
  CL_BARRIER(s7)
  la s2, cl_absm_buf
  la s3, cl_absm_buf_end
  csrw mscratch, s2
  li s5, 0x1a5a0002
  la t1, cl_absm_go
  la t0, cl_absm_ready
  li t2, 1
  sw t2, 0(t0)
  .globl cl_absm_loop
cl_absm_loop:
  lw t0, 4(s1)
  lw t3, 0(s2)
  addi s2, s2, 32
  bltu s2, s3, 1f
  la s2, cl_absm_buf
1:
  csrw mscratch, s2
  bne t0, s5, 2f
  lw t4, 0(t1)
  beqz t4, cl_absm_loop
  .globl cl_absm_loop_end
cl_absm_loop_end:
  li t0, 1
  sw t0, 0(s4)
  fence rw, rw
finish:
  li s7, 2
  CL_BARRIER(s7)
  PASS
2:
  FAIL(1)

  .section .shared, "aw", @progbits
  CL_SHARED_BARRIER
  CL_LINE(cl_absm_mod)
  CL_LINE(cl_absm_stop)
  .balign 32
  .globl cl_absm_wr
cl_absm_wr:
  .space 32 * NWR
  .globl cl_absm_buf
cl_absm_buf:
  .space 32 * NBUF
  .globl cl_absm_buf_end
cl_absm_buf_end:

  .bss
  .balign 4
  .globl cl_absm_ready
cl_absm_ready:
  .space 4
  .globl cl_absm_go
cl_absm_go:
  .space 4
