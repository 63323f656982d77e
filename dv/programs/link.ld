OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.start)
    *(.text .text.*)
  } :text

  . = ALIGN(64);
  .rodata : {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } :text

  . = ALIGN(64);
  .data : {
    *(.data .data.*)
    *(.sdata .sdata.*)
  } :data

  /* HTIF mailbox, each word on a line of its own */
  . = ALIGN(64);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(64);
  __bss_start = .;
  .bss : {
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
  }
  . = ALIGN(8);
  __bss_end = .;

  . = ALIGN(4096);
  . += 0x4000;
  __stack_top = .;
}
