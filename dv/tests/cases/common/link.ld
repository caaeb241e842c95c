/* Linker script of the test programs: everything in main memory from the reset vector
   0x8000_0000; tohost/fromhost in their own 64-byte aligned section for the HTIF exit
   protocol; a 16 KiB stack after .bss. [qch_check_start, qch_check_end) is the writable
   range (data, bss, stack) whose memory image the testbench compares with Spike's at every
   quiesce acceptance. */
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
  qch_check_start = .;
  .data : { *(.data .data.* .sdata .sdata.*) }
  . = ALIGN(16);
  _bss_start = .;
  .bss : { *(.sbss .sbss.* .bss .bss.* COMMON) }
  . = ALIGN(16);
  _bss_end = .;
  . += 0x4000;
  _stack_top = .;
  _end = .;
  qch_check_end = .;
}
