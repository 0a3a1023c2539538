        .equ DMA0, 0x00204000
        .equ DESC_A, 0x00110000
        .equ DESC_B, 0x00110020
        .equ DESC_OUT, 0x00110040
        .equ BUF0, 0x00111000
        .equ BUF1, 0x00112000
        .equ OUT0, 0x00114000
        .equ OUT1, 0x00115000
        .equ RESULT, 0x00113000
        .equ RUNS, 0x00113100
        .equ FRAMES_SRC, 0x80200000
        .equ FRAMES_OUT, 0x80300000
        .equ FRAME_BYTES, 1920
        .equ FRAMES, 6
        .equ GAIN, 3
        .org 0
        .entry start
start:  lih i0, hi(DMA0) | lih i1, hi(DESC_A) | lih i2, hi(FRAMES_SRC)
        movi r20, i0:lo(DMA0) | movi r21, i1:lo(DESC_A) | movi r1, i2:lo(FRAMES_SRC)
        lih i0, hi(BUF0) | lih i1, hi(BUF1) | lih i2, hi(RESULT)
        movi r2, i0:lo(BUF0) | movi r3, i1:lo(BUF1) | movi r7, i2:lo(RESULT)
        lih i3, 0x00010
        movi r4, i3:FRAME_BYTES | addi r22, r21, 32 | movi r5, 0
        addi r6, r1, FRAME_BYTES | movi r8, 5 | movi r25, 0

; Each run keeps its checksums in a block of its own
        lih i0, hi(RUNS)
        movi r23, i0:lo(RUNS)
        . | lw r24, [r23+0]
        addi r26, r24, 1 | slli r24, r24, 7
        add r7, r7, r24 | . | sw r26, [r23+0]

; The overlay channel has not started yet when the program starts
        . | lw r11, [r20+228]
        . | sw r11, [r7+1088]

; Input descriptors A and B name each other, both with IRQ and WAIT
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r4, [r21+8] | sw r25, [r21+12]
        . | sw r22, [r21+16] | sw r8, [r21+20]
        . | sw r6, [r22+0] | sw r3, [r22+4]
        . | sw r4, [r22+8] | sw r25, [r22+12]
        . | sw r21, [r22+16] | sw r8, [r22+20]

; The output descriptor moves one frame to DRAM and ends the chain
        lih i1, hi(FRAMES_OUT) | addi r27, r21, 64 | movi r9, 2
        movi r28, i1:lo(FRAMES_OUT)
        . | sw r4, [r27+8] | sw r25, [r27+12]
        . | sw r25, [r27+16] | sw r9, [r27+20]

; Start channel 0 on A. START leaves FRAME alone, and a FRAME left over from
; the previous run would hand over the first buffer while it is being filled.
        lih i0, hi(OUT0) | lih i1, hi(OUT1)
        movi r30, i0:lo(OUT0) | movi r26, i1:lo(OUT1) | movi r15, GAIN
        movi r9, 30 | movi r18, 16 | movi r19, FRAMES
        . | sw r9, [r20+4]
        movi r9, 1
        . | sw r21, [r20+8]
        . | sw r9, [r20+0]

; Each frame: wait for FRAME and clear it, scale the buffer into an output
; buffer with a running checksum, log the status of the overlay channel 7,
; move the input descriptor two frames on and send the output buffer to DRAM
; on channel 1
frame:  . | lw r10, [r20+4]
        and r10, r10, r18
        beq r10, r25, frame
        . | sw r18, [r20+4]
        andi r11, r5, 1 | movi r12, 0 | movi r13, 0
        add r14, r2, r25 | movi r16, 0 | add r29, r30, r25
        beq r11, r25, even
        add r14, r3, r25 | movi r16, 32 | add r29, r26, r25
even:   mtc ag0.base, r14
        mtc ag0.len, r12
        movi r17, 4
        mtc ag0.strd, r17
        mtc ag0.idx, r12
        mtc ag1.base, r29
        mtc ag1.len, r12
        mtc ag1.strd, r17
        mtc ag1.idx, r12
        loop0 480, scale_end
        . | lw r10, ag0
        mul r11, r10, r15
        add r13, r13, r11 | . | sw r11, ag1
scale_end:
        slli r17, r5, 2 | add r12, r21, r16
        add r17, r17, r7 | . | lw r10, [r12+0]
        . | sw r13, [r17+0] | lw r11, [r20+228]
        . | sw r11, [r17+1024]
        addi r10, r10, FRAME_BYTES
        addi r10, r10, FRAME_BYTES
        . | sw r10, [r12+0]

out_wait:
        . | lw r10, [r20+36]
        andi r10, r10, 1
        bne r10, r25, out_wait
        . | sw r29, [r27+0] | sw r28, [r27+4]
        addi r28, r28, FRAME_BYTES | movi r9, 1
        . | sw r27, [r20+40]
        . | sw r9, [r20+32]

        addi r5, r5, 1
        bne r5, r19, frame

; Abort channel 0, which is filling a frame nobody reads, and wait until both
; channels are idle
        movi r9, 2
        . | sw r9, [r20+0]
idle:   . | lw r10, [r20+4] | lw r11, [r20+36]
        or r10, r10, r11
        andi r10, r10, 1
        bne r10, r25, idle
        . | lw r10, [r20+4] | lw r11, [r20+36]
        . | sw r10, [r7+64] | sw r11, [r7+68]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
