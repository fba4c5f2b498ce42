/* ib_irq_asm.h: interrupt set-up, handlers and marker steps of the programs that take the level
 * external interrupt source 1 under D-cache sequences and atomics (irq_dc, irq_dc_x,
 * irq_dc_load, irq_fencei, irq_dc_fencei, irq_amo_evict, irq_amo_nc, amo_irq, lrsc_irq; with
 * ib_tb_asm.h).
 *   IRQ_BASE, R_ENABLE, R_MER, R_PRIO   interrupt controller and its registers
 *   PERIPH_REG                          peripheral register the handlers store to (the test
 *                                       drops the source at that store)
 *   TCM_STARVE                          TCM controller's starvation limit register
 *   irq_src1_on rb                      mtvec = irq_handler (direct mode); source 1 at
 *                                       priority 1, level (reset), enabled; MER = 3; MEIE,
 *                                       mnstatus.NMIE and mstatus.MIE set (uses t0 and rb)
 *   irq_entry                           irq_handler (4-byte aligned): `csrr x20, mcycle`,
 *                                       the handler's first instruction
 *   irq_exit_count rs                   rs stored to PERIPH_REG through x21, x22 incremented,
 *                                       then irq_ret: `mret`
 *   irq_handler_count                   irq_entry, then irq_exit_count x20 (x20 to x22 are
 *                                       the handler's; the program sets x21 and x22)
 *   irq_handler_ack                     irq_handler: `sw x0, 0(x21)`, `mret`
 *   irq_main                            main: ra saved in s0, x21 = PERIPH_REG, x22 = 0
 *   main_exit0                          ra restored from s0, returns exit code 0
 *   marker_data                         the marker word (64-bit aligned, in .data)
 *   delay n                             a loop of n iterations (uses t2)
 *   amo_marker_loop addr, n, flush      irq_src1_on t1, then n times: (with flush 1:
 *                                       cbo.flush of the line at addr,) delay 50, amoadd.w of
 *                                       1 to the word at addr, the iteration number stored to
 *                                       marker; then mstatus.MIE cleared and t1 = the word at
 *                                       addr (uses a0, a7, t0, t2, t5, s1, s2)
 *   mark c                              stores the marker (c << 8 | s9) to the word at s1, with
 *                                       s10 = the handler count x22 before it (uses t0)
 *   after_wait                          stores t0 to the word at s2, waits until the handler
 *                                       has run since the marker, increments s9 */

#define IRQ_BASE 0x20000000
#define R_ENABLE 0x010
#define R_MER 0x050
#define R_PRIO 0x080
#define TCM_STARVE 0x20003000
#define PERIPH_REG 0x40000020

  .macro irq_src1_on rb
  la t0, irq_handler
  csrw mtvec, t0
  li \rb, IRQ_BASE
  li t0, 0x10               /* source 1: priority 1 (PRIO word 0, bits 7:4); level (reset) */
  sw t0, R_PRIO(\rb)
  li t0, 2
  sw t0, R_ENABLE(\rb)
  li t0, 3
  sw t0, R_MER(\rb)
  li t0, 0x800
  csrs mie, t0
  csrsi 0x744, 8            /* mnstatus.NMIE: interrupts enabled at all (Smrnmi) */
  csrsi mstatus, 8
  .endm

  .macro irq_entry
  .balign 4
  .globl irq_handler
irq_handler:
  csrr x20, mcycle
  .endm

  .macro irq_exit_count rs
  sw \rs, 0(x21)
  addi x22, x22, 1
  .globl irq_ret
irq_ret:
  mret
  .endm

  .macro irq_handler_count
  irq_entry
  irq_exit_count x20
  .endm

  .macro irq_handler_ack
  .balign 4
  .globl irq_handler
irq_handler:
  sw x0, 0(x21)
  mret
  .endm

  .macro irq_main
  .globl main
main:
  mv s0, ra
  li x21, PERIPH_REG
  li x22, 0
  .endm

  .macro main_exit0
  mv ra, s0
  li a0, 0
  ret
  .endm

  .macro marker_data
  .data
  .balign 8
  .globl marker
marker:
  .word 0, 0
  .endm

  .macro delay n
  li t2, \n
97:
  addi t2, t2, -1
  bnez t2, 97b
  .endm

  .macro amo_marker_loop addr, n, flush
  irq_src1_on t1
  la s1, marker
  li a0, \addr
  li t5, 1
  li a7, \n
  li s2, 0
1:
  .if \flush
  cbo.flush (a0)
  .endif
  delay 50
  amoadd.w x0, t5, (a0)
  sw s2, 0(s1)
  addi s2, s2, 1
  blt s2, a7, 1b

  csrci mstatus, 8
  lw t1, 0(a0)
  .endm

  .macro mark c
  li t0, (\c << 8)
  or t0, t0, s9
  mv s10, x22
  sw t0, 0(s1)
  .endm

  .macro after_wait
  sw t0, 0(s2)
96:
  beq x22, s10, 96b
  addi s9, s9, 1
  .endm
