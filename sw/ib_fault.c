/*
 * ib_fault.c: driver of the Ibadan-CPU fault collector (see ib_fault.h).
 */
#include "ib_fault.h"

int ib_fault_pop(ib_fault_rec_t *rec) {
  uint32_t info = ib_fault_rd(IB_FLT_LOG_INFO);
  if (!(info & IB_FLT_INFO_VALID)) return 0;
  rec->src = (uint8_t)IB_FLT_INFO_SRC(info);
  rec->kind = (uint8_t)IB_FLT_INFO_KIND(info);
  rec->cls = (uint8_t)IB_FLT_INFO_CLS(info);
  rec->req = (uint8_t)IB_FLT_INFO_REQ(info);
  rec->syndrome = (uint8_t)IB_FLT_INFO_SYND(info);
  rec->addr = ib_fault_rd(IB_FLT_LOG_ADDR);
  rec->stamp = ib_fault_rd(IB_FLT_LOG_TIME);
  ib_fault_wr(IB_FLT_LOG_POP, 1u);
  return 1;
}

unsigned ib_fault_drain(ib_fault_rec_t *recs, unsigned max) {
  unsigned n = 0;
  while (n < max && ib_fault_pop(&recs[n])) n++;
  return n;
}

uint32_t ib_fault_nmi_ack(void) {
  uint32_t cause = ib_fault_rd(IB_FLT_NMI_CAUSE);
  ib_fault_wr(IB_FLT_NMI_CAUSE, cause);
  return cause;
}

int ib_fault_overflow(void) {
  uint32_t st = ib_fault_rd(IB_FLT_STATUS);
  if (!(st & IB_FLT_STATUS_OVERFLOW)) return 0;
  ib_fault_wr(IB_FLT_STATUS, IB_FLT_STATUS_OVERFLOW);
  return 1;
}
