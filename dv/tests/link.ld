/* Boyle-SMT test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  hart0_text (rx) : ORIGIN = 0x80000000, LENGTH = 2M
  hart0_data (rw) : ORIGIN = 0x80200000, LENGTH = 2M
  hart1_text (rx) : ORIGIN = 0x80400000, LENGTH = 2M
  hart1_data (rw) : ORIGIN = 0x80600000, LENGTH = 2M
  shared (rw) : ORIGIN = 0x80800000, LENGTH = 1M
}

/* The stacks grow down from the top of each data region. Random programs
   use the window at offset 1 MiB of each data region. */
PROVIDE(stack_top0 = ORIGIN(hart0_data) + LENGTH(hart0_data));
PROVIDE(stack_top1 = ORIGIN(hart1_data) + LENGTH(hart1_data));
PROVIDE(random_data0 = ORIGIN(hart0_data) + 0x100000);
PROVIDE(random_data1 = ORIGIN(hart1_data) + 0x100000);

SECTIONS
{
  .text0 :
  {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > hart0_text

  .data0 :
  {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > hart0_data

  .text1 :
  {
    KEEP(*(.hart1.text.init))
    *(.hart1.text .hart1.text.*)
  } > hart1_text

  .data1 :
  {
    *(.hart1.rodata .hart1.rodata.* .hart1.srodata .hart1.srodata.*)
    *(.hart1.data .hart1.data.* .hart1.sdata .hart1.sdata.*)
    *(.hart1.sbss .hart1.sbss.* .hart1.bss .hart1.bss.*)
  } > hart1_data

  .shared (NOLOAD) :
  {
    *(.shared .shared.*)
  } > shared

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
