        .org 0
        .entry start
start:  lih i0, 0x00101 | movi r2, 0 | movi r4, 400
        movi r1, i0:0 | movi r10, 0 | movi r3, 7
        lih i1, 0x12345
loop:   addi r2, r2, 1 | slli r6, r2, 2
        andi r6, r6, 0x3fc
        add r7, r1, r6 | movi r9, i1:0x678
        addi r4, r4, -1 | sw r2, [r7+0] | lw r5, [r7+4]
        mul r8, r5, r3 | add r11, r11, r5
        . | . | bne r4, r10, loop
after:  addi r12, r12, 1
        bkpt
        addi r13, r12, 2
        trap 31

        .org 0x400
halt:   j halt
