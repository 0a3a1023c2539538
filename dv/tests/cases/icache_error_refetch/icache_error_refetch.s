        .equ RESULT, 0x00101000
        .equ ICACHE, 0x00203000
        .equ ROUTINE, 0x80300080
        .equ LINES, 0x80600000
        .org 0
        .entry start
start:  lih i0, hi(RESULT) | lih i1, hi(ICACHE) | lih i2, hi(ROUTINE)
        movi r24, i0:lo(RESULT) | movi r20, i1:lo(ICACHE) | movi r1, i2:lo(ROUTINE)
        lih i0, hi(LINES)
        movi r21, i0:lo(LINES) | movi r10, 0 | movi r27, 0

; First call: both fills of the routine's line fail on the block at fail, and
; the bundle there traps FETCH_BUS. The handler returns here.
        callr r1
back:   . | sw r10, [r24+0]

; Idle well past the last beat of both failed fills, then call again
        movi r11, 600
delay:  addi r11, r11, -1
        bne r11, r27, delay
        callr r1
        . | sw r10, [r24+4]
        trap 31

; Trap vector: count the traps, record cause and address by cause code, and
; return to the caller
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
        mtc epc, r31
        rte
halt:   j halt

; Six DRAM store misses take every MSHR and hold the DTCM store behind them,
; and the IC_INV_CTRL load then waits in EX2 until the delayed fills end.
; Fetch meanwhile runs past the failed block and misses on the rest of the line.
        .section dram
        .org 0x80300080
routine: . | sw r1, [r21+0] | sw r1, [r21+64]
        . | sw r1, [r21+128] | sw r1, [r21+192]
        . | sw r1, [r21+256] | sw r1, [r21+320]
        . | sw r1, [r24+32]
        . | lw r12, [r20+12]
fail:   addi r10, r10, 1
        addi r10, r10, 10
        ret
