/*
 * ib_csr.h: a small driver for the core's CSRs: counter reads and performance-event setup.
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

#endif /* IB_CSR_H */
