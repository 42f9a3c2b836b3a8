/* Program, stack and HTIF mailboxes below the table window */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
    . = 0x80000000;
    .text : { *(.text.start) *(.text .text.*) }
    .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
    .data : { *(.data .data.* .sdata .sdata.*) }
    . = ALIGN(64);
    .tohost : { *(.tohost) }
    .bss (NOLOAD) : {
        bss_start = .;
        *(.bss .bss.* .sbss .sbss.* COMMON)
        . = ALIGN(16);
        bss_end = .;
    }
    . = ALIGN(16);
    . += 0x4000;
    stack_top = .;

    ASSERT(. <= 0x80100000, "program overlaps the table window")
}
