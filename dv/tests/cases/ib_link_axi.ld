/* ib_link_axi.ld: linker script of the test programs that run from AXI memory (through the
 * I-cache). Code (.text) in AXI memory from CODE_ORG; code of the section .devtext (uncached
 * fetch) in the AXI device region from DEV_ORG; read-only data, tohost, fromhost, initialized
 * data, bss and the stack in DTCM from DTCM_ORG (the data master has no path to AXI memory for
 * loads of constants in every configuration). CODE_ORG, CODE_LEN, DEV_ORG, DTCM_ORG and DTCM_LEN
 * come from --defsym (dv/sw.mk). The test bench loads every section directly into its memory. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = CODE_ORG;
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
    . = ALIGN(4);
  }
  __code_end = .;
  ASSERT(__code_end <= CODE_ORG + CODE_LEN, "code does not fit in its AXI memory window")

  . = DEV_ORG;
  .devtext : {
    *(.devtext .devtext.*)
    . = ALIGN(4);
  }

  . = DTCM_ORG;
  .tohost : {
    KEEP(*(.tohost))
  }
  .rodata : {
    . = ALIGN(8);
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(8);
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
