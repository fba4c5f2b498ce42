/* fault_axi_d.S: response timeouts of the AXI4 data master through the fault collector to the NMI
 * (run by the fault_axi_d test, which places a jump to nmi_entry at the NMI vector, initializes
 * the AXI-memory area DC_BASE and installs one drop rule per case in the AXI memory model: the
 * burst is answered 1500 cycles late). The program enables the NMI and programs AXI_TIMEOUT to
 * 200 cycles. Lines at DC_BASE + 0x1000 + 0x40 i, device words at 0x60002000 + 0x40 i:
 *   1  load miss whose R is late: precise load access fault, NMI (TIMEOUT), record of class
 *      uncorrected; after the late response a load of the line gets its data
 *   2  store miss whose refill is late: imprecise (the store is lost), NMI (TIMEOUT, FATAL),
 *      record of class fatal; the line works after the late response
 *   3  load with the D-cache disabled (uncached) whose R is late: load access fault, NMI,
 *      uncorrected
 *   4  AXI device store whose B is late: store access fault, NMI, uncorrected
 *   5  write-back of a dirty line (cbo.clean) whose B is late: imprecise, NMI, fatal
 *   6  load miss whose first beat comes in the cycle the counter expires: a normal response (no
 *      trap, no NMI, no record)
 * Handlers: FAULT_TRAP_HANDLER and FAULT_NMI_HANDLER (ib_fault_asm.h). */
#include "ib_fault_asm.h"
#include "ib_dc_asm.h"

#define TB (DC_BASE + 0x1000)
#define DEV 0x60002000
#define LIMIT 200
#define INFO_MASK 0x8000037f
#define INFO(src, kind, cls) (0x80000000 | ((cls) << 8) | ((kind) << 4) | (src))
#define SRC_AXI_D 5
#define KIND_TIMEOUT 4
#define CLS_UNCORR 1
#define CLS_FATAL 2

  .text
  FAULT_TRAP_HANDLER
  FAULT_NMI_HANDLER

/* Waits for the n-th NMI; then checks its cause, record and address (line of reg addr). */
#define EXPECT_NMI(code, n, cause, info, addr) \
  WAIT_NMI(code, n);                       \
  lw t3, 4(s2);                            \
  FCHECK(code + 1, t3, cause);             \
  lw t3, 8(s2);                            \
  li t1, INFO_MASK;                        \
  and t3, t3, t1;                          \
  FCHECK(code + 2, t3, info);              \
  lw t3, 12(s2);                           \
  andi t3, t3, -32;                        \
  andi t1, addr, -32;                      \
  beq t3, t1, 3f;                          \
  FEXIT(code + 3);                         \
3:

/* The trap count is n; with n > 0 the last trap had cause c and mtval reg addr. */
#define EXPECT_TRAPS(code, n) \
  lw t3, 0(s1);               \
  FCHECK(code, t3, n)

#define EXPECT_TRAP_AT(code, n, c, addr) \
  EXPECT_TRAPS(code, n);             \
  lw t3, 4(s1);                      \
  FCHECK(code + 1, t3, c);           \
  lw t3, 8(s1);                      \
  beq t3, addr, 4f;                  \
  FEXIT(code + 2);                   \
4:

  .globl main
main:
  li t0, MNSTATUS_NMIE
  csrs CSR_MNSTATUS, t0
  FLT_WR(FLT_AXI_TIMEOUT, LIMIT)
  FLT_RD(t0, FLT_AXI_TIMEOUT)
  FCHECK(1, t0, LIMIT)
  li s0, TB
  la s1, trap_rec
  la s2, nmi_rec
  li s3, DEV

  /* 1: load miss, R late */
  addi a1, s0, 0x000
  lw t0, 0(a1)
  EXPECT_NMI(10, 1, 0x10, INFO(SRC_AXI_D, KIND_TIMEOUT, CLS_UNCORR), a1)
  EXPECT_TRAP_AT(15, 1, 5, a1)
  WAIT_CYCLES(2000)
  addi a1, s0, 0x000
  lw t0, 4(a1)
  FCHECK(18, t0, 0x50001004)

  /* 2: store miss, refill late (the store is lost) */
  addi a1, s0, 0x040
  li t0, 0x2222
  sw t0, 0(a1)
  EXPECT_NMI(20, 2, 0x14, INFO(SRC_AXI_D, KIND_TIMEOUT, CLS_FATAL), a1)
  EXPECT_TRAPS(25, 1)
  WAIT_CYCLES(2000)
  addi a1, s0, 0x040
  li t0, 0x2223
  sw t0, 4(a1)
  lw t1, 4(a1)
  FCHECK(26, t1, 0x2223)

  /* 3: uncached load (D-cache disabled), R late */
  li t0, 1
  csrw 0x7c0, t0
  addi a1, s0, 0x080
  lw t0, 0(a1)
  li t0, 3
  csrw 0x7c0, t0
  EXPECT_NMI(30, 3, 0x10, INFO(SRC_AXI_D, KIND_TIMEOUT, CLS_UNCORR), a1)
  EXPECT_TRAP_AT(35, 2, 5, a1)
  WAIT_CYCLES(2000)

  /* 4: AXI device store, B late */
  addi a1, s3, 0x000
  li t0, 0x4444
  sw t0, 0(a1)
  EXPECT_NMI(40, 4, 0x10, INFO(SRC_AXI_D, KIND_TIMEOUT, CLS_UNCORR), a1)
  EXPECT_TRAP_AT(45, 3, 7, a1)
  WAIT_CYCLES(2000)

  /* 5: write-back B late */
  addi a1, s0, 0x100
  li t0, 0x5555
  sw t0, 0(a1)
  lw t1, 0(a1)
  FCHECK(50, t1, 0x5555)
  cbo.clean (a1)
  EXPECT_NMI(51, 5, 0x14, INFO(SRC_AXI_D, KIND_TIMEOUT, CLS_FATAL), a1)
  EXPECT_TRAPS(56, 3)
  WAIT_CYCLES(2000)

  /* 6: first beat in the expiry cycle: normal */
  addi a1, s0, 0x140
  lw t0, 0(a1)
  FCHECK(60, t0, 0x50001140)
  WAIT_CYCLES(500)
  EXPECT_TRAPS(61, 3)
  lw t3, 0(s2)
  FCHECK(62, t3, 5)

  /* Counters, status, causes */
  FLT_RD(t3, FLT_CNT_UNCORRECTED)
  FCHECK(70, t3, 3)
  FLT_RD(t3, FLT_CNT_FATAL)
  FCHECK(71, t3, 2)
  FLT_RD(t3, FLT_STATUS)
  FCHECK(72, t3, 0)
  FLT_RD(t3, FLT_NMI_CAUSE)
  FCHECK(73, t3, 0)
  FEXIT(0)

  FAULT_EXIT_CODE

  FAULT_RECORDS
