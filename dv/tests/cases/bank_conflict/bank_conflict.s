        .org 0
        .entry start
start:  lih i0, 0x00100 | movi r4, 1500 | movi r10, 0
        movi r1, i0:0
loop:   . | ld r12, [r1+0] | ld r14, [r1+8]
        . | ld r16, [r1+16] | ld r18, [r1+24]
        . | sd r12, [r1+32] | ld r20, [r1+40]
        addi r4, r4, -1 | ld r22, [r1+48] | sd r14, [r1+56]
        . | ld r24, [r1+0] | ld r26, [r1+64]
        . | sw r4, [r1+72] | lw r28, [r1+136]
        . | . | bne r4, r10, loop
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
