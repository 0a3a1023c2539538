        .equ IRQC, 0x00201000
        .equ RESULT, 0x00113300
        .org 0
        .entry start
start:  j main

        .org 0x400
halt:   j halt

; IE stays clear, and every load of IRQ_PENDING0 is compared with the model's
; pending bits, which it takes from the trace
        .org 0x2000
main:   lih i0, hi(IRQC) | lih i1, hi(RESULT)
        movi r27, i0:lo(IRQC) | movi r7, i1:lo(RESULT)
        lih i2, 0x01000 | lih i3, 0x09000
        movi r8, i2:0 | movi r10, i3:0 | movi r9, 3
        movi r1, 0 | movi r25, 0
        . | sw r10, [r27+0x000]
poll:   . | lw r2, [r27+0x000]
        addi r1, r1, 1 | and r3, r2, r8
        beq r3, r25, poll
        . | sw r10, [r27+0x000]
        addi r9, r9, -1
        bne r9, r25, poll
        . | lw r2, [r27+0x000]
        . | sw r1, [r7+0] | sw r2, [r7+4]
        trap 31
