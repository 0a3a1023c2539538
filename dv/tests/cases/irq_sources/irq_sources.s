        .equ CREG, 0x00200000
        .equ IRQC, 0x00201000
        .equ DC_ERR, 0x00203810
        .equ RESULT, 0x00113100
        .equ LINE_A, 0x80500000
        .equ LINE_B, 0x80500400
        .org 0
        .entry start
start:  j main

        .org 0x800
        j bell
        .org 0x980
        j monitor
        .org 0x990
        j overflow
        .org 0x9a0
        j bus_error
        .org 0x9b0
        j command

        .org 0xc00
trap:   j trap

        .org 0x1000
; Doorbell 0 ends the program, and its clear is the last store before RETI
bell:   movi r10, 1
        . | sw r10, [r26+0x044]
        movi r5, 1 | reti

monitor:
        addi r1, r1, 1
        . | sw r1, [r7+0]
        reti

; PERF_OVF is cleared over APB only, so the handler just counts
overflow:
        addi r2, r2, 1
        . | sw r2, [r7+4]
        reti

bus_error:
        addi r3, r3, 1 | movi r10, 1
        . | sw r3, [r7+8] | sw r10, [r28+0]
        reti

command:
        addi r4, r4, 1
        . | sw r4, [r7+12]
        reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i0, hi(CREG) | lih i1, hi(IRQC) | lih i2, hi(DC_ERR)
        movi r26, i0:lo(CREG) | movi r27, i1:lo(IRQC) | movi r28, i2:lo(DC_ERR)
        lih i0, hi(RESULT) | lih i1, hi(LINE_A) | lih i2, hi(LINE_B)
        movi r7, i0:lo(RESULT) | movi r22, i1:lo(LINE_A) | movi r23, i2:lo(LINE_B)
        movi r1, 0 | movi r2, 0 | movi r3, 0
        movi r4, 0 | movi r5, 0 | movi r25, 0
        . | sw r25, [r7+0] | sw r25, [r7+4]
        . | sw r25, [r7+8] | sw r25, [r7+12]

; Doorbell 0 at priority 5, sources 24 to 27 at 4 down to 1
        lih i3, 0x0f000
        movi r29, i3:1
        . | sw r29, [r27+0x010]
        movi r29, 5
        . | sw r29, [r27+0x020]
        lih i3, 0x00001
        movi r29, i3:0x234
        . | sw r29, [r27+0x02c]
        . | lw r29, [r27+0x010]
        movi r29, 1 | movi r8, 1 | movi r9, 2
        mtc status, r29

; Two store misses whose fills fail, the second once the first was reported
        . | sw r9, [r22+0]
miss1:  bne r3, r8, miss1
        . | sw r9, [r23+0]
miss2:  bne r3, r9, miss2

wait:   mtc status, r25
        bne r5, r25, finish
        wfi
        movi r29, 1
        mtc status, r29
        j wait

finish: trap 31
