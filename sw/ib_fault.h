/*
 * ib_fault.h: driver of the Ibadan-CPU fault collector (core-local page 2): read and pop the
 * error log, read and clear the NMI and fault causes, service the windowed watchdog. Machine
 * mode only (the page refuses U-mode accesses). Register fields: ib_regs.h.
 */
#ifndef IB_FAULT_H
#define IB_FAULT_H

#include <stdint.h>

#include "ib_regs.h"

/* One log record, decoded. */
typedef struct {
  uint8_t src;       /* IB_ESRC_* */
  uint8_t kind;      /* IB_EKIND_* */
  uint8_t cls;       /* IB_ECLS_* */
  uint8_t req;       /* IB_EREQ_* */
  uint8_t syndrome;  /* SECDED syndrome, or the watchdog expiry number */
  uint32_t addr;
  uint32_t stamp;    /* core cycle of the event (TIME) */
} ib_fault_rec_t;

/* Register access in the fault page. */
static inline uint32_t ib_fault_rd(uint32_t off) {
  return *(volatile uint32_t *)(IB_LPAGE_FAULT_BASE + off);
}

static inline void ib_fault_wr(uint32_t off, uint32_t val) {
  *(volatile uint32_t *)(IB_LPAGE_FAULT_BASE + off) = val;
}

/* Takes the oldest record out of the log: 1 and *rec filled, or 0 when the log is empty. */
int ib_fault_pop(ib_fault_rec_t *rec);

/* Pops up to max records into recs; returns the number popped. */
unsigned ib_fault_drain(ib_fault_rec_t *recs, unsigned max);

/* NMI_CAUSE, cleared for the bits returned (call from the NMI handler). */
uint32_t ib_fault_nmi_ack(void);

/* Overflow seen since the last call (clears STATUS.OVERFLOW). */
int ib_fault_overflow(void);

/* Services the windowed watchdog. */
static inline void ib_fault_wdt_kick(void) { ib_fault_wr(IB_FLT_WDT_KICK, IB_FLT_WDT_KICK_KEY); }

#endif /* IB_FAULT_H */
