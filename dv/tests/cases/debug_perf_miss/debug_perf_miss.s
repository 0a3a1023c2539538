        .equ DATA, 0x80700000
        .equ KERNEL, 0x80500000
        .org 0
        .entry start
start:  lih i0, hi(DATA) | lih i1, hi(KERNEL)
        movi r20, i0:lo(DATA) | movi r26, i1:lo(KERNEL) | movi r27, back

; Six loads of six DRAM lines and one more of the first line, with no branch
; before them, so no load runs on a wrong path
        . | lw r1, [r20+0] | lw r2, [r20+0x40]
        . | lw r3, [r20+0x80] | lw r4, [r20+0xc0]
        . | lw r5, [r20+0x100] | lw r6, [r20+0x140]
        . | lw r7, [r20+0x4]

; Eight new DRAM lines straight through, then back
        . | . | jr r26
back:   trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt

; Seven full lines of single-word bundles, and the way back (a NOP word and JR)
; at the start of the eighth, whose other words never run
        .org 0x80500000
kernel:
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
last:   . | . | jr r27
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
        addi r11, r11, 1
