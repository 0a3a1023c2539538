        .org 0
        .entry start
start:  j main

        .org 0x800
        j handler0
        .org 0xa00
        j handler32
        .org 0xa10
        j handler33
        .org 0xa20
        j handler34
        .org 0xa30
        j handler35
        .org 0xa40
        j handler36
        .org 0xa50
        j handler37
        .org 0xa60
        j handler38
        .org 0xa70
        j handler39
        .org 0xa80
        j handler40

        .org 0xc00
trap:   j trap

        .org 0x1000
handler0:
        movi r29, 1
        . | sw r29, [r26+0x044]
        . | lw r29, [r27+0x040]
        addi r20, r20, 1 | reti

handler32:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin32
        addi r21, r21, 1
spin32:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler33:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin33
        addi r21, r21, 1
spin33:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler34:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin34
        addi r21, r21, 1
spin34:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler35:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin35
        addi r21, r21, 1
spin35:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler36:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin36
        addi r21, r21, 1
spin36:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler37:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin37
        addi r21, r21, 1
spin37:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler38:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin38
        addi r21, r21, 1
spin38:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

handler39:
        mfc r28, ls1
        . | sw r28, [r30-4] | mfc r29, le1
        . | sw r29, [r30-8] | mfc r28, lc1
        addi r30, r30, -16 | sw r28, [r30-12] | loop1 150, spin39
        addi r21, r21, 1
spin39:
        . | lw r28, [r30+12] | lw r29, [r30+8]
        mtc ls1, r28
        . | lw r28, [r30+4]
        mtc le1, r29
        mtc lc1, r28
        addi r30, r30, 16 | reti

; First bundle stores to the DTCM behind a store buffer full of DRAM misses
handler40:
        addi r22, r22, 1 | sw r29, [r24+0x200]
        addi r21, r21, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00200000)
        movi r26, i3:lo(0x00200000)
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        lih i3, hi(0x00100000)
        movi r24, i3:lo(0x00100000)
        lih i3, hi(0x00107000)
        movi r30, i3:lo(0x00107000)
        movi r29, 1
        . | sw r29, [r27+0x010]
        movi r29, 511
        . | sw r29, [r27+0x014]
        . | sw r0, [r27+0x020]
        lih i3, 0x76543
        movi r29, i3:0x210
        . | sw r29, [r27+0x030]
        . | lw r29, [r27+0x014]
        movi r29, 1
        mtc status, r29
        movi r1, 3 | movi r2, 5 | movi r3, 7
        movi r4, 11 | movi r5, -13 | movi r6, 17
        movi r7, 1500

phase_idle:
        loop0 r7, idle_end
        add r10, r10, r1 | xor r11, r11, r2
        sub r12, r12, r3 | or r13, r13, r1
idle_end:

phase_dmac:
        loop0 r7, dmac_end
        dmac r8, r4, r6, 15 | dmac r9, r4, r2, 3
dmac_end:

phase_replay:
        loop0 r7, replay_end
        . | lw r14, [r24+0] | lw r15, [r24+0x40]
        . | ld r16, [r24+8] | ld r18, [r24+0x48]
replay_end:

phase_stores:
        loop0 r7, stores_end
        . | sb r1, [r24+0x100] | sb r2, [r24+0x140]
        . | sh r3, [r24+0x182] | sb r4, [r24+0x1c1]
stores_end:

phase_preempt:
        lih i3, 0x00004
        movi r23, i3:0x000
        loop0 r23, preempt_end
        add r10, r10, r1 | xor r11, r11, r2
preempt_end:

phase_wfi:
        wfi
        wfi
        wfi
        wfi

phase_commands:
        movi r23, zx:3000
        loop0 r23, commands_end
        add r10, r10, r1 | xor r11, r11, r2
commands_end:

; Each phase below runs until the AP moves the word at 0x107f00 on
phase_host:
        lih i3, hi(0x00107f00)
        movi r25, i3:lo(0x00107f00) | movi r9, 1
host_spin:
        add r10, r10, r1 | xor r11, r11, r2 | lw r5, [r25+0]
        bne r5, r9, host_spin

phase_load_miss:
        lih i3, hi(0x80100000)
        movi r8, i3:lo(0x80100000) | movi r12, 0 | movi r13, 64
        mtc ag0.base, r8
        mtc ag0.len, r12
        mtc ag0.strd, r13
        movi r9, 2
miss_pass:
        mtc ag0.idx, r12
        loop0 512, miss_end
        . | lw r14, ag0
        add r10, r10, r14
miss_end:
        . | lw r5, [r25+0]
        bne r5, r9, miss_pass

phase_store_miss:
        lih i3, hi(0x80140000)
        movi r8, i3:lo(0x80140000) | movi r13, 128
        addi r15, r8, 64
        mtc ag0.base, r8
        mtc ag0.strd, r13
        mtc ag1.base, r15
        mtc ag1.len, r12
        mtc ag1.strd, r13
        movi r9, 3
store_pass:
        mtc ag0.idx, r12
        mtc ag1.idx, r12
        loop0 128, store_end
        . | sw r1, ag0 | sw r2, ag1
        . | sw r3, ag0 | sw r4, ag1
store_end:
        . | lw r5, [r25+0]
        bne r5, r9, store_pass

; Descriptors A and B name each other with CTRL 0, so the chain streams until aborted
phase_pingpong:
        lih i0, hi(0x00204000) | lih i1, hi(0x00110000) | lih i2, hi(0x80200000)
        movi r16, i0:lo(0x00204000) | movi r17, i1:lo(0x00110000) | movi r18, i2:lo(0x80200000)
        lih i0, hi(0x00111000) | lih i1, hi(0x00112000) | lih i3, 0x00010
        movi r19, i0:lo(0x00111000) | movi r22, i1:lo(0x00112000) | movi r23, i3:1920
        addi r15, r17, 32 | addi r14, r18, 1920 | movi r9, 4
        . | sw r18, [r17+0] | sw r19, [r17+4]
        . | sw r23, [r17+8] | sw r12, [r17+12]
        . | sw r15, [r17+16] | sw r12, [r17+20]
        . | sw r14, [r15+0] | sw r22, [r15+4]
        . | sw r23, [r15+8] | sw r12, [r15+12]
        . | sw r17, [r15+16] | sw r12, [r15+20]
        movi r13, 1 | movi r22, 0
        . | sw r17, [r16+8]
        . | sw r13, [r16+0]
stream_spin:
        add r10, r10, r1 | xor r11, r11, r2 | lw r5, [r25+0]
        bne r5, r9, stream_spin
        movi r13, 2
        . | sw r13, [r16+0]
stream_idle:
        . | lw r5, [r16+4]
        andi r5, r5, 1
        bne r5, r12, stream_idle
        . | lw r5, [r16+4] | lw r6, [r16+16]
        . | sw r5, [r25+16] | sw r6, [r25+20]
        trap 31
