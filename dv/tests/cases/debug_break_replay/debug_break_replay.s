        .org 0
        .entry start
start:  lih i0, hi(0x80200000)
        movi r22, i0:lo(0x80200000) | movi r4, 1000 | movi r10, 0
loop:   addi r2, r2, 1
load:   . | lw r6, [r22+0]
after:  addi r22, r22, 64 | add r7, r7, r6
next:   addi r4, r4, -1
        . | . | bne r4, r10, loop
        trap 31

        .org 0x400
halt:   j halt
