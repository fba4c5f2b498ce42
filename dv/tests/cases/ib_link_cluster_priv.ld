/* ib_link_cluster_priv.ld: linker script of a cluster program with private data in AXI memory,
 * one image per core (the cluster IPC test, cl_ipc). The start-up copy (.text.boot, symbol
 * cl_boot, the core's boot address) runs from AXI memory at BOOT_ORG; the program's code and
 * read-only data (.text) run from the core's ITCM at ITCM_ORG and are stored in AXI memory
 * behind .text.boot, from where cl_boot copies them; tohost, initialized data, bss and the
 * stack lie in AXI memory from DATA_ORG (DATA_LEN bytes), as in the single-core layout of
 * dc_ftl_kernel. BOOT_ORG, ITCM_ORG, ITCM_LEN, DATA_ORG and DATA_LEN come from --defsym
 * (dv/cluster). */
OUTPUT_ARCH(riscv)
ENTRY(cl_boot)

SECTIONS
{
  . = BOOT_ORG;
  .boot : {
    KEEP(*(.text.boot))
    . = ALIGN(8);
  }

  . = ITCM_ORG;
  .text : AT(LOADADDR(.boot) + SIZEOF(.boot)) {
    KEEP(*(.text.init))
    *(.text .text.*)
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(8);
  }
  __itcm_start = ADDR(.text);
  __itcm_end = ADDR(.text) + SIZEOF(.text);
  __itcm_load = LOADADDR(.text);
  ASSERT(__itcm_end + 256 <= ITCM_ORG + ITCM_LEN, "code does not fit in ITCM")
  ASSERT(__itcm_load + SIZEOF(.text) <= DATA_ORG, "code image does not fit below the data")

  . = DATA_ORG;
  .tohost : AT(ADDR(.tohost)) {
    KEEP(*(.tohost))
  }
  .data : AT(ADDR(.data)) {
    . = ALIGN(8);
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(8);
  }
  .bss (NOLOAD) : {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }
  __stack_top = DATA_ORG + DATA_LEN;
  ASSERT(__bss_end + 1024 <= __stack_top, "data does not fit in the data region")
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
