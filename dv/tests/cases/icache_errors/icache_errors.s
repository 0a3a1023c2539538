        .equ RESULT, 0x00101000
        .equ FIRST, 0x80003000
        .equ SECOND, 0x80004000
        .org 0
        .entry start
start:  lih i0, hi(RESULT) | lih i1, hi(FIRST) | lih i2, hi(SECOND)
        movi r24, i0:lo(RESULT) | movi r1, i1:lo(FIRST) | movi r2, i2:lo(SECOND)
        addi r3, r2, 64 | movi r10, 0 | movi r27, 0
        lih i3, hi(resume)
        movi r26, i3:lo(resume)

; The second block of the first function fails once: FETCH_BUS, then a clean replay
        callr r1
resume: callr r1
        . | sw r10, [r24+0]

; The line after the second function fails once while it is prefetched, and the
; demand fetch after that must read it again without a trap
        callr r2
        movi r11, 200
delay:  addi r11, r11, -1
        bne r11, r27, delay
        callr r3
        . | sw r10, [r24+4]
        lih i3, hi(halt)
        movi r26, i3:lo(halt)
        trap 31

; Trap vector: count the traps and record cause and address by cause code
        .org 0x400
handler:
        mfc r28, cause
        mfc r29, faddr
        andi r25, r28, 31
        slli r25, r25, 3
        add r25, r25, r24
        . | sw r28, [r25+0x80] | sw r29, [r25+0x84]
        . | lw r25, [r24+0x200]
        addi r25, r25, 1
        . | sw r25, [r24+0x200]
        mtc epc, r26
        rte
halt:   j halt

        .section dram
        .org 0x80003000
first:  addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 1
        addi r10, r10, 10 | addi r12, r10, 1
        addi r10, r10, 10
        ret
        .org 0x80004000
second: addi r10, r10, 100
        ret
        .org 0x80004040
third:  addi r10, r10, 1000
        ret
