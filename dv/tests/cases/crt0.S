/* crt0.S: start-up code of the bare-metal test programs.
 * Clears every register (the register file starts random), sets the stack pointer and mtvec
 * (trap_vector: a program may define its own; the default ends the program with exit code
 * 0x100 + mcause), clears .bss, calls main and ends with tb_exit(main's return value).
 * Program end: a word store of (code << 1) | 1 to tohost; the testbench (and Spike) stop on it;
 * code 0 is a pass. tohost and fromhost are 64-bit words at the start of DTCM; tb_result is the
 * area the testbench reads results from (64 words). */
  .section .text.init, "ax"
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la sp, __stack_top
  la t0, trap_vector
  csrw mtvec, t0
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sw zero, 0(t0)
  addi t0, t0, 4
  j 1b
2:
  call main
  j tb_exit

/* tb_exit(a0): ends the program with exit code a0. */
  .globl tb_exit
tb_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sw a0, 0(t0)
3:
  j 3b

/* Default trap vector: ends the program with exit code 0x100 + mcause. */
  .weak trap_vector
  .balign 4
trap_vector:
  csrr a0, mcause
  addi a0, a0, 0x100
  j tb_exit

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0

  .bss
  .balign 4
  .globl tb_result
tb_result:
  .space 256
