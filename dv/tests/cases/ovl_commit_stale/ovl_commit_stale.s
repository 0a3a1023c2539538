        .equ FLAG, 0x00101000
        .equ ROUTINE, 0x80400040
        .equ DATA, 0x80500000
        .org 0
        .entry start
start:  lih i0, hi(FLAG) | lih i1, hi(ROUTINE) | lih i2, hi(DATA)
        movi r24, i0:lo(FLAG) | movi r1, i1:lo(ROUTINE) | movi r7, i2:lo(DATA)
        movi r14, 1

; The first call puts the routine's line in the I-cache
        callr r1
        . | sw r5, [r24+4]

; Wait while the AP rewrites the routine in DRAM
wait:   . | lw r11, [r24+0]
        bne r11, r14, wait

; The second call's load misses, so its bundle is fetched again and waits in
; decode while OVL_COMMIT invalidates the line
        addi r7, r7, 64
        callr r1
        . | sw r5, [r24+8]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
