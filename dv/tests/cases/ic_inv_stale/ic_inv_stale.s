        .equ FLAG, 0x00101000
        .equ ICACHE, 0x00203000
        .equ ROUTINE, 0x80403f00
        .equ LINES, 0x80600000
        .org 0
        .entry start
start:  lih i0, hi(FLAG) | lih i1, hi(ICACHE) | lih i2, hi(ROUTINE)
        movi r24, i0:lo(FLAG) | movi r20, i1:lo(ICACHE) | movi r1, i2:lo(ROUTINE)
        lih i3, hi(LINES) | movi r2, 128 | movi r3, 1
        movi r21, i3:lo(LINES) | movi r5, 0
        . | sw r1, [r20+4] | sw r2, [r20+8]

; The first call leaves the routine's lines in the I-cache
        callr r1
        . | sw r10, [r24+4]

; Wait while the AP rewrites the routine's last bundle in DRAM
wait:   . | lw r11, [r24+0]
        bne r11, r3, wait

; The second call's stores miss on new lines
        addi r21, r21, 1024
        callr r1
        . | sw r10, [r24+8]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
