/*
 * ib_irq.h: a small driver for the interrupt controller and the machine timer of the core-local
 * register block (register map: doc/registers.rst). Machine mode only: the block refuses U-mode
 * accesses.
 */
#ifndef IB_IRQ_H
#define IB_IRQ_H

#include <stdint.h>
#include "ib_regs.h"

#define IB_IRQ_REG(off) (*(volatile uint32_t *)(IB_LPAGE_IRQ + (off)))
#define IB_TMR_REG(off) (*(volatile uint32_t *)(IB_LPAGE_TIMER + (off)))

enum ib_irq_mode { IB_IRQ_LEVEL_MODE = 0, IB_IRQ_EDGE_MODE = 1 };

/* Disables and clears every source, sets all priorities to 0 and enables the controller with
 * its hardware inputs. Interrupts still need mie.MEIE and mstatus.MIE. */
static inline void ib_irq_init(unsigned sources)
{
  unsigned words = (sources + 31u) / 32u;
  for (unsigned w = 0; w < words; ++w) {
    IB_IRQ_REG(IB_IRQ_ENABLE + 4u * w) = 0u;
    IB_IRQ_REG(IB_IRQ_MODE + 4u * w) = 0u;
    IB_IRQ_REG(IB_IRQ_PCLR + 4u * w) = 0xFFFFFFFFu;
  }
  for (unsigned w = 0; w < (sources + 7u) / 8u; ++w) IB_IRQ_REG(IB_IRQ_PRIO + 4u * w) = 0u;
  IB_IRQ_REG(IB_IRQ_MER) = IB_IRQ_MER_ME | IB_IRQ_MER_HIE;
}

static inline void ib_irq_enable(unsigned src)
{
  IB_IRQ_REG(IB_IRQ_SET + 4u * (src / 32u)) = 1u << (src % 32u);
}

static inline void ib_irq_disable(unsigned src)
{
  IB_IRQ_REG(IB_IRQ_CLR + 4u * (src / 32u)) = 1u << (src % 32u);
}

/* Priority 1 (lowest) .. 7 (highest); 0 never interrupts. */
static inline void ib_irq_set_priority(unsigned src, unsigned prio)
{
  volatile uint32_t *r = &IB_IRQ_REG(IB_IRQ_PRIO + 4u * (src / 8u));
  unsigned sh = 4u * (src % 8u);
  *r = (*r & ~(0xFu << sh)) | ((prio & 0x7u) << sh);
}

static inline void ib_irq_set_mode(unsigned src, enum ib_irq_mode mode)
{
  volatile uint32_t *r = &IB_IRQ_REG(IB_IRQ_MODE + 4u * (src / 32u));
  uint32_t bit = 1u << (src % 32u);
  *r = (mode == IB_IRQ_EDGE_MODE) ? (*r | bit) : (*r & ~bit);
}

/* Software trigger and clear of a source's pending latch. */
static inline void ib_irq_trigger(unsigned src)
{
  IB_IRQ_REG(IB_IRQ_PSET + 4u * (src / 32u)) = 1u << (src % 32u);
}

/* Acknowledge: clears the pending latch (the core's entry already acknowledges an edge source;
 * a handler that polls or runs in direct mode calls it itself). */
static inline void ib_irq_ack(unsigned src)
{
  IB_IRQ_REG(IB_IRQ_ACK + 4u * (src / 32u)) = 1u << (src % 32u);
}

/* Source of the interrupt being handled (direct mtvec mode): the last one taken. */
static inline unsigned ib_irq_claim(void)
{
  return IB_IRQ_VEC_ID(IB_IRQ_REG(IB_IRQ_VECTOR));
}

/* Completion: the running level is restored by the handler's MRET; a level source must have its
 * device request cleared first. This returns the running level for diagnostics. */
static inline unsigned ib_irq_level(void)
{
  return IB_IRQ_LEVEL_L(IB_IRQ_REG(IB_IRQ_LEVEL));
}

/* Machine timer */
static inline uint64_t ib_timer_read(void)
{
  uint32_t hi, lo, hi2;
  do {
    hi = IB_TMR_REG(IB_TMR_MTIMEH);
    lo = IB_TMR_REG(IB_TMR_MTIME);
    hi2 = IB_TMR_REG(IB_TMR_MTIMEH);
  } while (hi != hi2);
  return ((uint64_t)hi << 32) | lo;
}

/* Sets mtimecmp without a spurious MTIP in between. */
static inline void ib_timer_set(uint64_t cmp)
{
  IB_TMR_REG(IB_TMR_MTIMECMP) = 0xFFFFFFFFu;
  IB_TMR_REG(IB_TMR_MTIMECMPH) = (uint32_t)(cmp >> 32);
  IB_TMR_REG(IB_TMR_MTIMECMP) = (uint32_t)cmp;
}

static inline void ib_timer_prescale(unsigned div_minus_one)
{
  IB_TMR_REG(IB_TMR_PRESCALE) = div_minus_one & 0xFFFFu;
}

static inline void ib_soft_irq(unsigned on)
{
  IB_TMR_REG(IB_TMR_MSIP) = on & 1u;
}

#endif /* IB_IRQ_H */
