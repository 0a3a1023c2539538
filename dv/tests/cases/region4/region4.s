        .org 0
        .entry start
start:  movi r1, 40 | movi r20, 0
        lih i3, 0x80002
        movi r21, i3:0x000
        . | . | jr r21

        .org 0x400
halt:   j halt

; A counted loop in DRAM, run through the one way left to the cache
        .org 0x80002000
dram:   addi r2, r2, 3 | xor r5, r5, r2
        addi r1, r1, -1 | . | bne r1, r20, dram
        lih i2, 0x00024
        movi r22, i2:0x010
        . | . | jr r22

; Code in the third converted way of region 4
        .org 0x00024010
r4code: addi r3, r2, 1 | slli r6, r2, 3
        addi r7, r3, -5
        xor r8, r7, r6 | addi r9, r8, 2
        trap 31
