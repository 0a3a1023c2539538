        .org 0
        .entry start
start:  movi r1, 199 | movi r20, 0
        lih i3, 0x80000
        movi r21, i3:0x508
        . | . | jr r21

; The same loop as branch_cost, placed in DRAM at the same block offset
        .org 0x80000508
kernel:
        addi r2, r2, 1 | addi r3, r3, 1 | addi r6, r6, 2
kernel_mid:
        addi r4, r4, 1
kernel_end:
        addi r1, r1, -1 | xor r5, r5, r2 | bne r1, r20, kernel
        trap 31

        .org 0x400
halt:   j halt
