        .equ ICACHE, 0x00203000
        .equ LINE_B, 0x80001040
        .org 0
        .entry start
start:  lih i0, hi(ICACHE) | lih i1, hi(LINE_B) | movi r5, 0
        movi r20, i0:lo(ICACHE) | movi r1, i1:lo(LINE_B) | movi r2, 64
        . | sw r1, [r20+4] | sw r2, [r20+8]
        lih i2, hi(line_a) | lih i3, hi(split)
        movi r6, i2:lo(line_a) | movi r7, i3:lo(split) | movi r3, 1
        callr r6
inval:  . | lw r12, [r20+12]
        andi r12, r12, 1
        bne r12, r5, inval
        isync
        callr r7
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt

; Line A starts the invalidate of line B and runs on into the split bundle, whose
; second word is in line B
        .section dram
        .org 0x80001000
line_a: . | sw r3, [r20+12]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
split:  movi r10, 1 | movi r11, 2
        ret
