/* Bare-metal programs for the commit-log flow */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.start)
    *(.text .text.*)
  }

  /* Keep the host words on their own page, away from test data */
  . = ALIGN(0x1000);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(0x1000);
  .data : {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
  }
  .bss (NOLOAD) : ALIGN(64) {
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(64);
    . += 0x2000;
    stack_top = .;
  }
  _end = .;
}
