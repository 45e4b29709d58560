/* ============================================================================
 * link.ld : linker script for test programs at 0x80000000
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;

  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  . = ALIGN(4096);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(4096);
  .data : {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
  }

  .bss : {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }

  . = ALIGN(4096);
  .stack (NOLOAD) : {
    . += 0x4000;
    lv_stack_top = .;
    . += 0x1000;
    lv_trap_stack_top = .;
  }

  _end = .;
}
