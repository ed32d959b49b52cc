/* Native test programs: as link.ld, with the data on pages of its own, so that no
   store of the program lands on a page whose code is translated */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text.init : { *(.text.init) } > ram
  .text : { *(.text .text.*) } > ram
  .tohost : ALIGN(4096) { *(.tohost) } > ram
  . = ALIGN(64);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ram
  .data : { *(.data .data.*) } > ram
  .sdata : {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram
  . = ALIGN(64);
  __bss_start = .;
  .sbss : { *(.sbss .sbss.* .scommon) } > ram
  .bss : { *(.bss .bss.* COMMON) } > ram
  . = ALIGN(64);
  __bss_end = .;
  . = ALIGN(16);
  __stack_bottom = .;
  . = . + 16K;
  __stack_top = .;
  _end = .;
}
