        .equ FLAG, 0x00101000
        .equ OVL_DRAM, 0x80400000
        .equ OVL_REGION, 0x8000
        .org 0
        .entry start
start:  lih i0, hi(FLAG) | lih i1, hi(OVL_DRAM) | lih i2, hi(OVL_REGION)
        movi r24, i0:lo(FLAG) | movi r1, i1:lo(OVL_DRAM) | movi r2, i2:lo(OVL_REGION)
        movi r14, 1

; Run the first image from DRAM, so its lines sit in the I-cache
        callr r1
        . | sw r10, [r24+4]

; Wait while the AP replaces the image, loads it into region 1 and commits it
wait:   . | lw r11, [r24+0]
        bne r11, r14, wait

; The committed region and the DRAM image must both be the new one
        callr r2
        . | sw r10, [r24+8]
        callr r1
        . | sw r10, [r24+12]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
