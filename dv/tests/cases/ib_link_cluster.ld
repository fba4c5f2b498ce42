/* ib_link_cluster.ld: linker script of the two-core cluster programs (cl_*). Both cores run the
 * same image. Code (.text) in AXI memory from CODE_ORG, fetched through each core's I-cache and
 * the shared L2; the shared data (.shared, line-aligned) in AXI memory from SHARED_ORG; tohost,
 * bss and the stack in each core's own DTCM from DTCM_ORG. The cluster bench loads only the AXI
 * memory sections (into its memory model): the programs have no initialized data or read-only
 * data in DTCM. CODE_ORG, SHARED_ORG, DTCM_ORG and DTCM_LEN come from --defsym (dv/cluster). */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = CODE_ORG;
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(4);
  }
  ASSERT(. <= SHARED_ORG, "code does not fit below the shared data")

  . = SHARED_ORG;
  .shared : {
    *(.shared .shared.*)
    . = ALIGN(32);
  }

  . = DTCM_ORG;
  .tohost : {
    KEEP(*(.tohost))
  }
  .data : {
    *(.data .data.* .sdata .sdata.*)
  }
  ASSERT(SIZEOF(.data) == 0, "cluster programs keep no initialized data in DTCM")
  .bss (NOLOAD) : {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }
  __stack_top = DTCM_ORG + DTCM_LEN;
  ASSERT(__bss_end + 1024 <= __stack_top, "data does not fit in DTCM")
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
