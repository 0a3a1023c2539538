        .org 0
        .entry start
start:  movi r1, 199 | movi r20, 0
        j kernel

; The target bundle crosses into the next 16-byte block
        .org 0x508
kernel:
        addi r2, r2, 1 | addi r3, r3, 1 | addi r6, r6, 2
kernel_mid:
        addi r4, r4, 1
kernel_end:
        addi r1, r1, -1 | xor r5, r5, r2 | bne r1, r20, kernel
        trap 31

        .org 0x400
halt:   j halt
