/* ib_tb_io.h: interface of the test programs to the testbench: program end (tb_exit), the
 * result words the testbench reads (tb_result, 64 words, stored with full-word stores), and
 * counter access. */
#ifndef IB_TB_IO_H
#define IB_TB_IO_H

#include <stdint.h>

extern volatile uint32_t tb_result[64];
void tb_exit(int code) __attribute__((noreturn));

#define TB_CSR_READ(name)                                   \
  ({                                                        \
    uint32_t v_;                                            \
    __asm__ volatile("csrr %0, " #name : "=r"(v_)::"memory"); \
    v_;                                                     \
  })

#define TB_CSR_WRITE(name, val) __asm__ volatile("csrw " #name ", %0" ::"r"(val) : "memory")

#endif
