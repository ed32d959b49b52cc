/* Test programs: one image at the boot address */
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
  . = ALIGN(64);
  .tohost : { *(.tohost) } > ram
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
