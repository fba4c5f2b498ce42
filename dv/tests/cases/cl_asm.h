/* cl_asm.h: macros of the two-core cluster programs (cl_*, with ib_tb_asm.h). Both cores run
 * the same image; the core's role is its hart number's bit 0 (the cluster gives its cores hart
 * IDs hart_id_i and hart_id_i + 1, the bench drives hart_id_i even). Every value a program
 * stores to shared memory is unique per address (the coherence checker of the cluster bench
 * identifies the store a load read by its value).
 *   CL_INIT               s11 = role (0 or 1), s10 = a per-core seed of CL_DELAY; built with
 *                         CL_UNCACHED (the image set for the cluster bench's cache-less
 *                         validation system) it first turns the D-cache off (mcachectl.DC_EN)
 *                         and sets EXCL_RETRY to 255 (AMOs become AXI exclusive accesses)
 *   CL_DELAY(mask)        a pseudo-random pause of 1 to mask + 1 loop turns (xorshift of s10;
 *                         uses t6), so that the cores' accesses interleave differently
 *   CL_BARRIER(reg)       barrier of both cores on the word cl_barrier: reg holds the barrier's
 *                         number n (1, 2, ...); amoadd.w of 1, then loads until the word is at
 *                         least 2 * n (uses t4, t5, t6)
 *   CL_SHARED_BARRIER     the barrier word, alone in its 32-byte line of .shared
 *   CL_LINE(name)         a 32-byte aligned, zeroed line of .shared named name
 *   cl_copy_itcm from, to, org  (assembler macro) copies the words from .. to to the core's
 *                         ITCM at org (uses t0 .. t3; t2 ends past the copy)
 *   cl_kernel_to_itcm org, pad  (assembler macro) k_begin .. k_end copied to org, pad bytes
 *                         zeroed behind the copy (fetch runs ahead of the kernel's ret), fence.i
 *   cl_handler_to_itcm vec  (assembler macro) h_start .. h_end copied to vec, fence.i,
 *                         mtvec = vec (direct mode)
 *   cl_traffic_step       (assembler macro) one turn of coherent traffic: amoadd.w of 1 on the
 *                         counter at s4, a load of the other core's line at s6, a store of a
 *                         unique value ({s11, gp}, gp counts them) to this core's line at s5
 *                         (uses t0) */
#ifndef CL_ASM_H
#define CL_ASM_H

#ifdef CL_UNCACHED
#define CL_DC_OFF        \
  csrci 0x7c0, 2;        \
  li t6, 0x20005004;     \
  li t5, 255;            \
  sw t5, 0(t6)
#else
#define CL_DC_OFF
#endif

#define CL_INIT           \
  CL_DC_OFF;              \
  csrr s11, mhartid;      \
  andi s11, s11, 1;       \
  li s10, 0x2545f491;     \
  slli t6, s11, 7;        \
  xor s10, s10, t6;       \
  addi s10, s10, 77

#define CL_DELAY(mask)    \
  slli t6, s10, 13;       \
  xor s10, s10, t6;       \
  srli t6, s10, 17;       \
  xor s10, s10, t6;       \
  slli t6, s10, 5;        \
  xor s10, s10, t6;       \
  andi t6, s10, mask;     \
96:                       \
  addi t6, t6, -1;        \
  bgez t6, 96b

#define CL_BARRIER(reg)       \
  la t5, cl_barrier;          \
  li t4, 1;                   \
  amoadd.w t6, t4, (t5);      \
  slli t4, reg, 1;            \
95:                           \
  lw t6, 0(t5);               \
  blt t6, t4, 95b

#define CL_LINE(name) \
  .balign 32;         \
  .globl name;        \
name:                 \
  .space 32

#define CL_SHARED_BARRIER \
  CL_LINE(cl_barrier)

  .macro cl_copy_itcm from, to, org
  la t0, \from
  la t1, \to
  li t2, \org
1:
  lw t3, 0(t0)
  sw t3, 0(t2)
  addi t0, t0, 4
  addi t2, t2, 4
  bltu t0, t1, 1b
  .endm

  .macro cl_handler_to_itcm vec
  cl_copy_itcm h_start, h_end, \vec
  fence.i
  li t0, \vec
  csrw mtvec, t0
  .endm

  .macro cl_traffic_step
  li t0, 1
  amoadd.w zero, t0, (s4)
  lw t0, 0(s6)
  addi gp, gp, 1
  slli t0, s11, 31
  or t0, t0, gp
  sw t0, 0(s5)
  .endm

  .macro cl_kernel_to_itcm org, pad
  cl_copy_itcm k_begin, k_end, \org
  addi t1, t2, \pad
2:
  sw zero, 0(t2)
  addi t2, t2, 4
  bltu t2, t1, 2b
  fence.i
  .endm

#endif
