        .org 0
        .entry start
start:  lih i0, 0x00101 | movi r2, 0 | movi r4, 1500
        movi r1, i0:0 | movi r10, 0 | movi r3, 7
loop:   addi r2, r2, 1 | slli r6, r2, 3
        andi r6, r6, 0x7f8
        add r7, r1, r6
        addi r4, r4, -1 | sw r2, [r7+0] | lw r5, [r7+4]
        mul r8, r5, r3 | sd r2, [r7+8]
        . | . | bne r4, r10, loop
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
