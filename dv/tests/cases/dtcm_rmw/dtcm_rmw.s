        .org 0
        .entry start
start:  lih i0, 0x00101 | movi r2, 0 | movi r4, 400
        movi r1, i0:0 | movi r20, 0

; The core owns bytes 1 of four words and the upper half of a fifth
loop:   addi r2, r2, 1 | sb r2, [r1+1] | sb r2, [r1+5]
        . | sb r2, [r1+9] | sb r2, [r1+13]
        addi r4, r4, -1 | sh r2, [r1+18]
        . | . | bne r4, r20, loop
        trap 31

        .org 0x400
halt:   j halt
