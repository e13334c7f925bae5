/* =============================================================================
 * spike.ld : memory map of the Spike walk programs
 * ============================================================================= */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* Tables are built in their own region, so the replay can pick out exactly
 * their stores. Data pages for 4 KiB leaves follow it. */
pt_pool_start   = 0x80400000;
pt_pool_end     = 0x80800000;
data_pool_start = 0x81000000;
data_pool_end   = 0x81800000;

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  . = ALIGN(16);
  . += 0x4000;
  stack_top = .;
  ASSERT(stack_top < pt_pool_start, "program overlaps the table pool")
}
