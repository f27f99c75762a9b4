OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 2M
}

SECTIONS
{
  .text 0x80000000 : {
    *(.text.init)
    *(.text)
    *(.rodata)
    *(.data)
  } > ram

  .tohost 0x80040000 (NOLOAD) : {
    *(.tohost)
  } > ram

  .pagetable 0x80041000 (NOLOAD) : {
    *(.pagetable)
  } > ram

  .signature 0x801DE000 (NOLOAD) : {
    begin_signature = .;
    *(.dump)
    . = 0x2000;
    data_base = .;
    . = 0x22000;
    end_signature = .;
  } > ram

  /DISCARD/ : { *(.riscv.attributes) *(.comment) }
}
