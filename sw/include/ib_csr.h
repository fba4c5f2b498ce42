/*
 * ib_csr.h: a small driver for the core's CSRs: counter reads, performance-event setup and, with
 * the FP unit (ftl), the FP state (mstatus.FS, fcsr).
 */
#ifndef IB_CSR_H
#define IB_CSR_H

#include <stdint.h>
#include "ib_regs.h"

#define IB_CSR_READ(csr) ({ uint32_t v_; __asm__ volatile("csrr %0, " #csr : "=r"(v_)); v_; })
#define IB_CSR_WRITE(csr, val) __asm__ volatile("csrw " #csr ", %0" :: "r"((uint32_t)(val)))
#define IB_CSR_SET(csr, bits) __asm__ volatile("csrs " #csr ", %0" :: "r"((uint32_t)(bits)))
#define IB_CSR_CLEAR(csr, bits) __asm__ volatile("csrc " #csr ", %0" :: "r"((uint32_t)(bits)))

/* 64-bit counter read that is consistent across a carry into the upper half. */
static inline uint64_t ib_read_mcycle(void)
{
  uint32_t hi, lo, hi2;
  do {
    hi = IB_CSR_READ(mcycleh);
    lo = IB_CSR_READ(mcycle);
    hi2 = IB_CSR_READ(mcycleh);
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

static inline uint64_t ib_read_minstret(void)
{
  uint32_t hi, lo, hi2;
  do {
    hi = IB_CSR_READ(minstreth);
    lo = IB_CSR_READ(minstret);
    hi2 = IB_CSR_READ(minstreth);
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

/* Select the event of hardware performance counter 3 and clear it. */
static inline void ib_hpm3_setup(uint32_t event)
{
  IB_CSR_WRITE(mhpmevent3, event);
  IB_CSR_WRITE(mhpmcounter3, 0);
  IB_CSR_WRITE(mhpmcounter3h, 0);
}

/* FP unit present (misa.F). */
static inline int ib_fp_present(void)
{
  return (IB_CSR_READ(misa) & IB_MISA_F) != 0u;
}

/* Enable the FP state (mstatus.FS = Initial when it is Off; no effect without the FP unit, where
 * FS is not writable). The write waits until no FP operation is in flight. */
static inline void ib_fp_enable(void)
{
  if ((IB_CSR_READ(mstatus) & IB_MSTATUS_FS_MASK) == IB_MSTATUS_FS_OFF) {
    IB_CSR_SET(mstatus, IB_MSTATUS_FS_INITIAL);
  }
}

/* Read and clear the accrued FP flags (IB_FFLAG_*); waits for the FP operations in flight. */
static inline uint32_t ib_fp_flags_take(void)
{
  uint32_t v_;
  __asm__ volatile("csrrw %0, %1, zero" : "=r"(v_) : "i"(IB_CSR_FFLAGS));
  return v_;
}

/* Set the dynamic rounding mode (IB_FRM_*). */
static inline void ib_fp_set_rm(uint32_t rm)
{
  __asm__ volatile("csrw %0, %1" :: "i"(IB_CSR_FRM), "r"(rm));
}

#endif /* IB_CSR_H */
