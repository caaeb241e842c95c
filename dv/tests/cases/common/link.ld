/* Linker script of the test programs: everything in main memory from the reset vector
   0x8000_0000; tohost/fromhost in their own 64-byte aligned section for the HTIF exit
   protocol; a 16 KiB stack after .bss. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  .text : { *(.text .text.*) }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  . = ALIGN(16);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  . = ALIGN(16);
  .data : { *(.data .data.* .sdata .sdata.*) }
  . = ALIGN(16);
  _bss_start = .;
  .bss : { *(.sbss .sbss.* .bss .bss.* COMMON) }
  . = ALIGN(16);
  _bss_end = .;
  . += 0x4000;
  _stack_top = .;
  _end = .;
}
