ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  .rodata : ALIGN(64) { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : ALIGN(64) { *(.data .data.* .sdata .sdata.*) }
  .tohost : ALIGN(64) { *(.tohost) }
  .bss : ALIGN(64) { *(.bss .bss.* .sbss .sbss.* COMMON) }

  /* the stack is left out of the image, the simulator's memory is zero */
  . = ALIGN(64) + 0x4000;
  stack_top = .;
}
