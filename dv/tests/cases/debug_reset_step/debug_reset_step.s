        .org 0
        .entry start
start:  lih i0, hi(0x00101000)
        movi r1, i0:lo(0x00101000) | movi r2, 0 | movi r3, 7
        lih i1, hi(20000)
        movi r4, i1:lo(20000) | movi r10, 0
loop:   addi r2, r2, 1 | slli r6, r2, 3
        andi r6, r6, 0x3f8
        add r7, r1, r6
        addi r4, r4, -1 | sw r2, [r7+0] | lw r5, [r7+4]
        mul r8, r5, r3 | sd r2, [r7+8]
        . | lw r9, [r7+0] | lw r11, [r7+16]
        add r12, r9, r11 | mul r13, r8, r3
        . | . | bne r4, r10, loop
        trap 31

        .org 0x400
halt:   j halt
