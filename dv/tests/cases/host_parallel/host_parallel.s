        .org 0
        .entry start
start:  lih i0, 0x00104 | movi r2, 0 | movi r3, 1
        movi r1, i0:0 | movi r4, 400 | movi r5, 0
        movi r10, 0
loop:   add r2, r2, r3 | sw r2, [r1+0] | lw r6, [r1+8]
        addi r3, r3, 3 | sd r2, [r1+16] | ld r8, [r1+0]
        addi r1, r1, 8
        addi r4, r4, -1 | add r5, r5, r6 | lw r9, [r1+4]
        . | . | bne r4, r10, loop
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
