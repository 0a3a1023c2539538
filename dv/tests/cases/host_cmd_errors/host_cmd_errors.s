        .equ FLAG, 0x00101000
        .equ REGS, 0x00200000
        .org 0
        .entry start
start:  lih i0, hi(FLAG) | lih i1, hi(REGS)
        movi r24, i0:lo(FLAG) | movi r25, i1:lo(REGS)
        movi r14, 1

; Host state as the core sees it after boot
        . | lw r1, [r25+0x024]
        . | lw r2, [r25+0x028]
        . | lw r3, [r25+0x04c]
        . | sw r1, [r24+4] | sw r2, [r24+8]
        . | sw r3, [r24+12]

; Spin in region 0 while the AP sends commands
wait:   . | lw r11, [r24+0]
        bne r11, r14, wait
        trap 31

        .org 0x400
halt:   j halt
