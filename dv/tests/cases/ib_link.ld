/* ib_link.ld: linker script of the bare-metal test programs. Code and read-only data in ITCM
 * from ITCM_ORG; tohost (program end), fromhost, initialized data, bss and the stack in DTCM from
 * DTCM_ORG. ITCM_ORG, ITCM_LEN, DTCM_ORG and DTCM_LEN come from --defsym (dv/sw.mk). The test
 * bench loads .data directly into DTCM, so nothing is copied at start-up. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = ITCM_ORG;
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(4);
  }
  __itcm_end = .;
  ASSERT(__itcm_end <= ITCM_ORG + ITCM_LEN, "code does not fit in ITCM")

  . = DTCM_ORG;
  .tohost : {
    KEEP(*(.tohost))
  }
  .data : {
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
  __stack_top = DTCM_ORG + DTCM_LEN;
  ASSERT(__bss_end + 1024 <= __stack_top, "data does not fit in DTCM")
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
