OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  . = ALIGN(8);
  .data : { *(.rodata .rodata.* .data .data.*) }
  .bss : { *(.bss .bss.* COMMON) }

  /* the table pool of the generator starts at 0x81000000 */
  ASSERT(. <= 0x81000000, "program overlaps the page table pool")
}
