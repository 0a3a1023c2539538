        .equ DMA0, 0x00204000
        .equ DESC_A, 0x00110000
        .equ DESC_B, 0x00110020
        .equ BUF0, 0x00111000
        .equ BUF1, 0x00112000
        .equ RESULT, 0x00113000
        .equ FRAMES_SRC, 0x80200000
        .equ FRAME_BYTES, 1920
        .equ FRAMES, 8
        .org 0
        .entry start
start:  lih i0, hi(DMA0) | lih i1, hi(DESC_A) | lih i2, hi(FRAMES_SRC)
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

; Start the channel on A
        movi r9, 1 | movi r18, 16 | movi r19, FRAMES
        . | sw r21, [r20+8]
        . | sw r9, [r20+0]

; Each frame: wait for FRAME, clear it, sum the buffer just filled and move its
; descriptor two frames on
frame:  . | lw r10, [r20+4]
        and r10, r10, r18
        beq r10, r25, frame
        . | sw r18, [r20+4]
        andi r11, r5, 1 | movi r12, 0 | movi r13, 0
        movi r14, i0:lo(BUF0) | movi r16, 0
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
        addi r5, r5, 1
        bne r5, r19, frame

; Abort the channel, which is filling a frame nobody reads, and wait until it is idle
        movi r9, 2
        . | sw r9, [r20+0]
idle:   . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, idle
        andi r10, r10, 8
        . | sw r10, [r7+32]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
