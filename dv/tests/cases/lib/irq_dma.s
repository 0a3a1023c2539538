        .equ DMA0, 0x00204000
        .equ DMA1, 0x00204020
        .equ IRQC, 0x00201000
        .equ DESC_A, 0x00110000
        .equ DESC_C, 0x00110040
        .equ BUF0, 0x00111000
        .equ BUF1, 0x00112000
        .equ RESULT, 0x00113000
        .equ FRAMES_SRC, 0x80200000
        .equ OUT, 0x80300000
        .equ FRAME_BYTES, 1920
        .equ FRAMES, 8
        .org 0
        .entry start
start:  j main

        .org 0x900
        j frame_done
        .org 0x910
        j copy_done

        .org 0xc00
trap:   j trap

        .org 0x1000
; The last frame keeps FRAME set, so channel 0 waits in WAIT until main aborts it
frame_done:
        addi r9, r5, 1 | andi r11, r5, 1
        beq r9, r19, keep
        . | sw r18, [r20+4]
keep:   movi r12, 0 | movi r13, 0 | movi r16, 0
        lih i0, hi(BUF0) | lih i1, hi(BUF1)
        movi r14, i0:lo(BUF0)
        beq r11, r25, even
        movi r14, i1:lo(BUF1) | movi r16, 32
even:   mtc ag0.base, r14
        mtc ag0.len, r12
        movi r17, 4
        mtc ag0.strd, r17
        mtc ag0.idx, r12
        loop0 480, sum_end
        . | lw r10, ag0
        add r13, r13, r10
sum_end:
        slli r17, r5, 2 | add r12, r21, r16
        add r17, r17, r7 | . | lw r10, [r12+0]
        . | sw r13, [r17+0]
        addi r10, r10, FRAME_BYTES
        addi r10, r10, FRAME_BYTES
        . | sw r10, [r12+0]
        addi r5, r5, 1 | reti

; The clear of DONE and FRAME is the last store before RETI
copy_done:
        movi r16, 0x12
        . | sw r16, [r23+4]
        movi r24, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i0, hi(DMA0) | lih i1, hi(DESC_A) | lih i2, hi(FRAMES_SRC)
        movi r20, i0:lo(DMA0) | movi r21, i1:lo(DESC_A) | movi r1, i2:lo(FRAMES_SRC)
        lih i0, hi(BUF0) | lih i1, hi(BUF1) | lih i2, hi(RESULT)
        movi r2, i0:lo(BUF0) | movi r3, i1:lo(BUF1) | movi r7, i2:lo(RESULT)
        lih i3, 0x00010
        movi r4, i3:FRAME_BYTES | addi r22, r21, 32 | movi r5, 0
        addi r6, r1, FRAME_BYTES | movi r8, 5 | movi r25, 0

; Descriptors A and B name each other, both with IRQ and WAIT
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r4, [r21+8] | sw r25, [r21+12]
        . | sw r22, [r21+16] | sw r8, [r21+20]
        . | sw r6, [r22+0] | sw r3, [r22+4]
        . | sw r4, [r22+8] | sw r25, [r22+12]
        . | sw r21, [r22+16] | sw r8, [r22+20]

; Sources 16 and 17 enabled, channel 1 the more urgent
        lih i3, hi(IRQC)
        movi r27, i3:lo(IRQC)
        lih i3, 0x00030
        movi r29, i3:0
        . | sw r29, [r27+0x010]
        movi r29, 0x12
        . | sw r29, [r27+0x028]
        . | lw r29, [r27+0x010]

; Channel 0 starts on A, and the handler does the rest
        movi r9, 1 | movi r18, 16 | movi r19, FRAMES
        movi r24, 0 | addi r23, r20, 32
        . | sw r21, [r20+8]
        . | sw r9, [r20+0]

; IE is clear across the test and the WFI, so no wake-up is lost
frames: mtc status, r25
        beq r5, r19, frames_done
        wfi
        movi r29, 1
        mtc status, r29
        j frames

frames_done:
        movi r9, 2
        . | sw r9, [r20+0]
idle:   . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, idle

; Channel 1 writes the eight sums to DRAM with IRQ and LAST
        lih i0, hi(DESC_C) | lih i1, hi(OUT)
        movi r12, i0:lo(DESC_C) | movi r13, i1:lo(OUT)
        lih i3, 0x00010
        movi r14, i3:32 | movi r15, 3 | movi r9, 1
        . | sw r7, [r12+0] | sw r13, [r12+4]
        . | sw r14, [r12+8] | sw r25, [r12+12]
        . | sw r25, [r12+16] | sw r15, [r12+20]
        . | sw r12, [r23+8]
        . | sw r9, [r23+0]
copy:   mtc status, r25
        bne r24, r25, copied
        wfi
        movi r29, 1
        mtc status, r29
        j copy

copied: trap 31
