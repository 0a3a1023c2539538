        .org 0
        .entry start
start:  movi r1, 199 | movi r20, 0
        j kernel

; Two call sites alternate, so only the return stack predicts the return
        .org 0x500
kernel:
        addi r2, r2, 1 | call func
        addi r3, r3, 1 | call func
kernel_end:
        addi r1, r1, -1 | bne r1, r20, kernel
        trap 31

        .org 0x580
func:   addi r4, r4, 1 | ret

        .org 0x400
halt:   j halt
