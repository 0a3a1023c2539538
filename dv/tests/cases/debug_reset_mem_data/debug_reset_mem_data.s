        .org 0
        .entry start
start:  lih i0, hi(0x00105000)
        movi r1, i0:lo(0x00105000) | movi r4, 16 | movi r10, 0
loop:   . | lw r2, [r1+0] | lw r3, [r1+4]
        add r5, r2, r3 | addi r4, r4, -1
        . | sw r5, [r1+8] | .
        . | . | bne r4, r10, loop
        trap 31

        .org 0x400
halt:   j halt
