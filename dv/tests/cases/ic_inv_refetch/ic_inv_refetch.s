        .equ RESULT, 0x00101000
        .equ ICACHE, 0x00203000
        .equ DCACHE, 0x00203800
        .equ ROUTINE, 0x80404000
        .equ LINES, 0x80600000
        .equ SPAN, 0x2000       ; 128 lines, a walk of about 130 cycles
        .org 0
        .entry start
start:  lih i0, hi(RESULT) | lih i1, hi(ICACHE) | lih i2, hi(ROUTINE)
        movi r24, i0:lo(RESULT) | movi r20, i1:lo(ICACHE) | movi r1, i2:lo(ROUTINE)
        lih i0, hi(LINES) | lih i1, hi(DCACHE) | lih i2, hi(patch)
        movi r21, i0:lo(LINES) | movi r25, i1:lo(DCACHE) | movi r22, i2:lo(patch)
        lih i3, hi(SPAN) | movi r4, 0 | movi r5, 0
        movi r2, i3:lo(SPAN) | addi r23, r1, stale - routine | addi r26, r1, 63

; The first call writes 0 to IC_INV_CTRL and leaves the routine in the I-cache
        callr r1
        . | sw r10, [r24+4] | sw r13, [r24+8]

; New code for the two bundles at stale, stored through the D-cache
        . | lw r6, [r22+0] | lw r7, [r22+4]
        . | lw r8, [r22+8] | lw r9, [r22+12]
        . | sw r6, [r23+0] | sw r7, [r23+4]
        . | sw r8, [r23+8] | sw r9, [r23+12]

; Clean the routine's line
        . | sw r1, [r25+0] | sw r26, [r25+4]
        movi r6, 1
        . | sw r6, [r25+8]
clean:  . | lw r12, [r25+12]
        andi r12, r12, 1
        bne r12, r5, clean

; The second call invalidates the range from inside the routine and runs on
; into the new bundles without ISYNC
        . | sw r1, [r20+4] | sw r2, [r20+8]
        addi r21, r21, 1024 | movi r4, 1
        callr r1
        . | sw r10, [r24+12] | sw r13, [r24+16]
        . | sw r14, [r24+20]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt

; Replacement words for stale, copied by the program
        .section dtcm
        .org 0x00102000
patch:  movi r13, 2 | lw r14, [r20+12]
        movi r10, 34 | movi r11, 36

; IC_INV_CTRL takes r4, then six DRAM store misses take every MSHR and hold the
; DTCM store behind them. The first BUSY load waits in EX2 for that store until
; long after the walk, with the two bundles at stale in EX1 and decode.
        .section dram
        .org 0x80404000
routine: . | sw r4, [r20+12] | sw r1, [r21+0]
        . | sw r1, [r21+64] | sw r1, [r21+128]
        . | sw r1, [r21+192] | sw r1, [r21+256]
        . | sw r1, [r21+320] | sw r1, [r24+32]
        . | lw r12, [r20+12]
stale:  movi r13, 1 | lw r14, [r20+12]
        movi r10, 17 | movi r11, 19
        ret
