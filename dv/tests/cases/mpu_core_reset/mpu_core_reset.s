        .equ MPU, 0x00202000
        .equ OUT, 0x00101000
        .equ LINES, 0x80600000
        .org 0
        .entry start
start:  lih i0, hi(MPU) | lih i1, hi(OUT) | lih i2, hi(LINES)
        movi r20, i0:lo(MPU) | movi r21, i1:lo(OUT) | movi r22, i2:lo(LINES)

; The active set, which lockstep compares with the model's
        . | lw r1, [r20+0]
        . | sw r1, [r21+0]

; Dirty DRAM lines make the next core reset clean the D-cache, so the
; sequence is long enough for MPU_COMMIT to land in its quiesce
        . | sw r1, [r22+0] | sw r1, [r22+64]
        . | sw r1, [r22+128] | sw r1, [r22+192]
        . | sw r1, [r22+256] | sw r1, [r22+320]
        . | sw r1, [r22+384] | sw r1, [r22+448]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
