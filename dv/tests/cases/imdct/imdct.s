        .equ X_BASE, 0x105000
        .equ TABLE_BASE, 0x106000
        .equ Y_BASE, 0x107000
        .org 0
        .entry start
start:  lih i0, 0x00105 | lih i1, 0x00106 | lih i2, 0x00107
        movi r1, i0:0 | movi r2, i1:0 | movi r3, i2:0
        movi r4, 128 | movi r5, 8 | movi r6, 0

; Spectrum pairs wrap every pass, table and outputs run linearly
        mtc ag0.base, r1
        mtc ag0.len, r4
        mtc ag0.strd, r5
        mtc ag1.base, r2
        mtc ag1.strd, r5
        mtc ag2.base, r3
        mtc ag2.strd, r5

kernel: loop1 32, outer_end
        movi r8, 0 | movi r9, 0 | loop0 16, inner_end
        . | ld r10, ag0 | ld r12, ag1
        nop
        dmac r8, r10, r12, 15 | dmac r9, r10, r13, 15
inner_end:
        nop
        nop
kernel_end:
        . | sd r8, ag2
outer_end:
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
