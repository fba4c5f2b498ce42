/* dc_ftl_kernel.c: the FTL kernel of ftl_kernel.c with its data (mapping table, CRC tables,
 * bitmap, requests, descriptors), the stack, tohost and tb_result in AXI memory: dv/sw.mk links
 * this program with the data region at the AXI memory base (its TB_SW_LAYOUT override). The
 * tables are built before the measured region, so the kernel runs on a warm D-cache. */
#include "ftl_kernel.c"
