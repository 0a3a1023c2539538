; Written by check.py in this folder (python3 check.py > loop_cost.s)
        .org 0
        .entry start
start:          j main

; Handler of source 28
        .org 0x1c0
irq_nested:     j n_body

; Handler of source 32. No other line source is enabled, so it may run past the next vectors.
; With r13 set it saves both loops, runs a nest of its own and restores them by MTC.
        .org 0x200
irq_vector:     addi r21, r21, 1 | addi r22, r22, 3
irq_work:       add r23, r23, r21 | xor r24, r24, r22
irq_level:      mfc r25, ilevel
irq_choose:     bne r13, r20, irq_loop
irq_return:     reti
irq_loop:       mfc r15, ls0
irq_save_le0:   mfc r16, le0
irq_save_lc0:   mfc r17, lc0
irq_save_ls1:   mfc r18, ls1
irq_save_le1:   mfc r19, le1
irq_save_lc1:   mfc r26, lc1
irq_nest:       loop1 2, irq_outer_end
irq_inner:      loop0 3, irq_inner_end
irq_b0:         addi r23, r23, 1 | addi r24, r24, 1
irq_inner_end:  addi r22, r22, 1
irq_outer_end:  mtc ls0, r15
irq_load_le0:   mtc le0, r16
irq_load_lc0:   mtc lc0, r17
irq_load_ls1:   mtc ls1, r18
irq_load_le1:   mtc le1, r19
irq_load_lc1:   mtc lc1, r26
irq_resume:     reti

        .org 0x300
n_body:         mfc r15, ls0
n_save_le0:     mfc r16, le0
n_save_lc0:     mfc r17, lc0
n_save_ls1:     mfc r18, ls1
n_save_le1:     mfc r19, le1
n_save_lc1:     mfc r26, lc1
n_tick:         call tick
n_lead0:        nop
n_lead1:        nop
n_lead2:        nop
n_lead3:        nop
n_lead4:        nop
n_lead5:        nop
n_nest:         loop1 3, n_outer_end
n_inner:        loop0 5, n_end
n_b0:           addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
n_b1:           addi r5, r5, 1
n_b2:           addi r6, r6, 1 | addi r7, r7, 1
n_end:          addi r8, r8, 1
n_outer_end:    mtc ls0, r15
n_load_le0:     mtc le0, r16
n_load_lc0:     mtc lc0, r17
n_load_ls1:     mtc ls1, r18
n_load_le1:     mtc le1, r19
n_load_lc1:     mtc lc1, r26
n_resume:       reti

; Trap vector: spin once the program has ended
        .org 0x400
halt:           j halt

        .org 0x800
main:
                nop
w0:             loop1 4, w0_outer_end
                loop0 6, w0_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
w0_end:
                addi r8, r8, 1
w0_outer_end:
window:         nop
                nop
c0:             loop1 4, c0_outer_end
                loop0 6, c0_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c0_end:
                addi r8, r8, 1
c0_outer_end:
                nop
c1:             loop1 4, c1_outer_end
                loop0 6, c1_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c1_end:
                addi r8, r8, 1
c1_outer_end:
                nop
c2:             loop1 4, c2_outer_end
                loop0 6, c2_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c2_end:
                addi r8, r8, 1
c2_outer_end:
                nop
c3:             loop1 4, c3_outer_end
                loop0 6, c3_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c3_end:
                addi r8, r8, 1
c3_outer_end:
                nop
c4:             loop1 4, c4_outer_end
                loop0 6, c4_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c4_end:
                addi r8, r8, 1
c4_outer_end:
c5:             loop1 4, c5_outer_end
                loop0 6, c5_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c5_end:
                addi r8, r8, 1
c5_outer_end:
c6:             loop1 4, c6_outer_end
                loop0 6, c6_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c6_end:
                addi r8, r8, 1
c6_outer_end:
c7:             loop1 4, c7_outer_end
                loop0 6, c7_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c7_end:
                addi r8, r8, 1
c7_outer_end:
c8:             loop1 4, c8_outer_end
                loop0 6, c8_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
c8_end:
                addi r8, r8, 1
c8_outer_end:
                nop
                nop
c9:             loop1 4, c9_outer_end
                loop0 6, c9_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
c9_end:
                addi r8, r8, 1
c9_outer_end:
                nop
                nop
c10:            loop1 4, c10_outer_end
                loop0 6, c10_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
c10_end:
                addi r8, r8, 1
c10_outer_end:
                nop
                nop
c11:            loop1 4, c11_outer_end
                loop0 6, c11_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
c11_end:
                addi r8, r8, 1
c11_outer_end:
                nop
                nop
c12:            loop1 4, c12_outer_end
                loop0 6, c12_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c12_end:
                addi r8, r8, 1
c12_outer_end:
                nop
                nop
                nop
c13:            loop1 4, c13_outer_end
                loop0 6, c13_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c13_end:
                addi r8, r8, 1
c13_outer_end:
                nop
                nop
                nop
c14:            loop1 4, c14_outer_end
                loop0 6, c14_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c14_end:
                addi r8, r8, 1
c14_outer_end:
                nop
                nop
                nop
c15:            loop1 4, c15_outer_end
                loop0 6, c15_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c15_end:
                addi r8, r8, 1
c15_outer_end:
                nop
                nop
                nop
c16:            loop1 4, c16_outer_end
                loop0 6, c16_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
c16_end:
                addi r8, r8, 1
c16_outer_end:
                nop
c17:            loop1 4, c17_outer_end
                loop0 6, c17_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
c17_end:
                addi r8, r8, 1
c17_outer_end:
                nop
c18:            loop1 4, c18_outer_end
                loop0 6, c18_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
c18_end:
                addi r8, r8, 1
c18_outer_end:
                nop
c19:            loop1 4, c19_outer_end
                loop0 6, c19_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
c19_end:
                addi r8, r8, 1
c19_outer_end:
                nop
c20:            loop1 4, c20_outer_end
                loop0 6, c20_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
c20_end:
                addi r8, r8, 1
c20_outer_end:
c21:            loop1 4, c21_outer_end
                loop0 6, c21_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
c21_end:
                addi r8, r8, 1
c21_outer_end:
c22:            loop1 4, c22_outer_end
                loop0 6, c22_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
c22_end:
                addi r8, r8, 1
c22_outer_end:
c23:            loop1 4, c23_outer_end
                loop0 6, c23_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
c23_end:
                addi r8, r8, 1
c23_outer_end:
c24:            loop1 4, c24_end
                loop0 6, c24_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c24_end:
                nop
                nop
c25:            loop1 4, c25_end
                loop0 6, c25_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c25_end:
                nop
                nop
c26:            loop1 4, c26_end
                loop0 6, c26_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c26_end:
                nop
                nop
c27:            loop1 4, c27_end
                loop0 6, c27_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
c27_end:
                nop
                nop
c28:            loop1 4, c28_end
                loop0 6, c28_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c28_end:
                nop
c29:            loop1 4, c29_end
                loop0 6, c29_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c29_end:
                nop
c30:            loop1 4, c30_end
                loop0 6, c30_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c30_end:
                nop
c31:            loop1 4, c31_end
                loop0 6, c31_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
c31_end:
window_end:     nop
exits:          movi r20, 0
                movi r10, 9 | movi r11, 3
x0:             loop1 r11, x0_outer_end
                movi r2, 0
                loop0 r10, x0_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
x0_end:
                addi r8, r8, 1
x0_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
x1:             loop1 r11, x1_outer_end
                movi r2, 0
                loop0 r10, x1_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
x1_end:
                addi r8, r8, 1
x1_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
x2:             loop1 r11, x2_outer_end
                movi r2, 0
                loop0 r10, x2_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
x2_end:
                addi r8, r8, 1
x2_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
x3:             loop1 r11, x3_outer_end
                movi r2, 0
                loop0 r10, x3_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
x3_end:
                addi r8, r8, 1
x3_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
x4:             loop1 r11, x4_outer_end
                movi r2, 0
                loop0 r10, x4_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
x4_end:
                addi r8, r8, 1
x4_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x5:             loop1 r11, x5_outer_end
                movi r2, 0
                loop0 r10, x5_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
x5_end:
                addi r8, r8, 1
x5_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x6:             loop1 r11, x6_outer_end
                movi r2, 0
                loop0 r10, x6_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
x6_end:
                addi r8, r8, 1
x6_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x7:             loop1 r11, x7_outer_end
                movi r2, 0
                loop0 r10, x7_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
x7_end:
                addi r8, r8, 1
x7_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x8:             loop1 r11, x8_outer_end
                movi r2, 0
                loop0 r10, x8_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x8_end:
                addi r8, r8, 1
x8_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
                nop
x9:             loop1 r11, x9_outer_end
                movi r2, 0
                loop0 r10, x9_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x9_end:
                addi r8, r8, 1
x9_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
                nop
x10:            loop1 r11, x10_outer_end
                movi r2, 0
                loop0 r10, x10_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x10_end:
                addi r8, r8, 1
x10_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
                nop
x11:            loop1 r11, x11_outer_end
                movi r2, 0
                loop0 r10, x11_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x11_end:
                addi r8, r8, 1
x11_outer_end:
                nop
                movi r10, 9 | movi r11, 3
                nop
                nop
x12:            loop1 r11, x12_outer_end
                movi r2, 0
                loop0 r10, x12_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
x12_end:
                addi r8, r8, 1
x12_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x13:            loop1 r11, x13_outer_end
                movi r2, 0
                loop0 r10, x13_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
x13_end:
                addi r8, r8, 1
x13_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x14:            loop1 r11, x14_outer_end
                movi r2, 0
                loop0 r10, x14_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
x14_end:
                addi r8, r8, 1
x14_outer_end:
                nop
                movi r10, 9 | movi r11, 3
x15:            loop1 r11, x15_outer_end
                movi r2, 0
                loop0 r10, x15_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r5, r5, 1
x15_end:
                addi r8, r8, 1
x15_outer_end:
                nop
                movi r5, 7
                nop
x16:            loop1 3, x16_outer_end
                movi r2, 0
                loop0 8, x16_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x16_skip
                addi r6, r6, 1
x16_skip:
                addi r7, r7, 1
x16_end:
                addi r8, r8, 1
x16_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x17:            loop1 3, x17_outer_end
                movi r2, 0
                loop0 8, x17_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x17_skip
                addi r6, r6, 1
x17_skip:
                addi r7, r7, 1
x17_end:
                addi r8, r8, 1
x17_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x18:            loop1 3, x18_outer_end
                movi r2, 0
                loop0 8, x18_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x18_skip
                addi r6, r6, 1
x18_skip:
                addi r7, r7, 1
x18_end:
                addi r8, r8, 1
x18_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x19:            loop1 3, x19_outer_end
                movi r2, 0
                loop0 8, x19_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x19_skip
                addi r6, r6, 1
x19_skip:
                addi r7, r7, 1
x19_end:
                addi r8, r8, 1
x19_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x20:            loop1 3, x20_outer_end
                movi r2, 0
                loop0 8, x20_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x20_skip
                addi r6, r6, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x20_skip:
                addi r7, r7, 1
x20_end:
                addi r8, r8, 1
x20_outer_end:
                nop
                movi r5, 7
                nop
x21:            loop1 3, x21_outer_end
                movi r2, 0
                loop0 8, x21_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x21_skip
                addi r6, r6, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x21_skip:
                addi r7, r7, 1
x21_end:
                addi r8, r8, 1
x21_outer_end:
                nop
                movi r5, 7
                nop
x22:            loop1 3, x22_outer_end
                movi r2, 0
                loop0 8, x22_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x22_skip
                addi r6, r6, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x22_skip:
                addi r7, r7, 1
x22_end:
                addi r8, r8, 1
x22_outer_end:
                nop
                movi r5, 7
                nop
x23:            loop1 3, x23_outer_end
                movi r2, 0
                loop0 8, x23_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x23_skip
                addi r6, r6, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
x23_skip:
                addi r7, r7, 1
x23_end:
                addi r8, r8, 1
x23_outer_end:
                nop
                movi r12, 8 | movi r5, 7
x24:            loop1 3, x24_outer_end
                movi r2, 0
                loop0 r12, x24_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x24_skip
                addi r6, r6, 1
x24_skip:
                addi r7, r7, 1
x24_end:
                addi r8, r8, 1
x24_outer_end:
                nop
                movi r12, 8 | movi r5, 7
                nop
                nop
x25:            loop1 3, x25_outer_end
                movi r2, 0
                loop0 r12, x25_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x25_skip
                addi r6, r6, 1
x25_skip:
                addi r7, r7, 1
x25_end:
                addi r8, r8, 1
x25_outer_end:
                nop
                movi r12, 8 | movi r5, 7
                nop
                nop
x26:            loop1 3, x26_outer_end
                movi r2, 0
                loop0 r12, x26_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x26_skip
                addi r6, r6, 1
x26_skip:
                addi r7, r7, 1
x26_end:
                addi r8, r8, 1
x26_outer_end:
                nop
                movi r12, 8 | movi r5, 7
                nop
                nop
x27:            loop1 3, x27_outer_end
                movi r2, 0
                loop0 r12, x27_end
                addi r2, r2, 1
                seq r3, r2, r5
                bne r3, r20, x27_skip
                addi r6, r6, 1
x27_skip:
                addi r7, r7, 1
x27_end:
                addi r8, r8, 1
x27_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x28:            loop1 3, x28_outer_end
                movi r2, 0
                loop0 8, x28_end
                addi r2, r2, 1
                j x28_skip
                addi r6, r6, 1
x28_skip:
                addi r7, r7, 1
x28_end:
                addi r8, r8, 1
x28_outer_end:
                nop
                movi r5, 7
x29:            loop1 3, x29_outer_end
                movi r2, 0
                loop0 8, x29_end
                addi r2, r2, 1
                j x29_skip
                addi r6, r6, 1
x29_skip:
                addi r7, r7, 1
x29_end:
                addi r8, r8, 1
x29_outer_end:
                nop
                movi r5, 7
x30:            loop1 3, x30_outer_end
                movi r2, 0
                loop0 8, x30_end
                addi r2, r2, 1
                j x30_skip
                addi r6, r6, 1
x30_skip:
                addi r7, r7, 1
x30_end:
                addi r8, r8, 1
x30_outer_end:
                nop
                movi r5, 7
x31:            loop1 3, x31_outer_end
                movi r2, 0
                loop0 8, x31_end
                addi r2, r2, 1
                j x31_skip
                addi r6, r6, 1
x31_skip:
                addi r7, r7, 1
x31_end:
                addi r8, r8, 1
x31_outer_end:
                nop
                movi r5, 7
x32:            loop1 3, x32_outer_end
                movi r2, 0
                loop0 8, x32_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x32_skip
                addi r6, r6, 1
x32_skip:
                addi r7, r7, 1
x32_end:
                addi r8, r8, 1
x32_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x33:            loop1 3, x33_outer_end
                movi r2, 0
                loop0 8, x33_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x33_skip
                addi r6, r6, 1
x33_skip:
                addi r7, r7, 1
x33_end:
                addi r8, r8, 1
x33_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x34:            loop1 3, x34_outer_end
                movi r2, 0
                loop0 8, x34_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x34_skip
                addi r6, r6, 1
x34_skip:
                addi r7, r7, 1
x34_end:
                addi r8, r8, 1
x34_outer_end:
                nop
                movi r5, 7
                nop
                nop
                nop
x35:            loop1 3, x35_outer_end
                movi r2, 0
                loop0 8, x35_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x35_skip
                addi r6, r6, 1
x35_skip:
                addi r7, r7, 1
x35_end:
                addi r8, r8, 1
x35_outer_end:
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                movi r5, 7
x36:            loop1 3, x36_outer_end
                movi r2, 0
                loop0 8, x36_end
                addi r2, r2, 1
                j x36_skip
                addi r6, r6, 1
x36_skip:
                addi r7, r7, 1
x36_end:
                addi r8, r8, 1
x36_outer_end:
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                movi r5, 7
x37:            loop1 3, x37_outer_end
                movi r2, 0
                loop0 8, x37_end
                addi r2, r2, 1
                j x37_skip
                addi r6, r6, 1
x37_skip:
                addi r7, r7, 1
x37_end:
                addi r8, r8, 1
x37_outer_end:
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                movi r5, 7
x38:            loop1 3, x38_outer_end
                movi r2, 0
                loop0 8, x38_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x38_skip
                addi r6, r6, 1
x38_skip:
                addi r7, r7, 1
x38_end:
                addi r8, r8, 1
x38_outer_end:
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                movi r5, 7
x39:            loop1 3, x39_outer_end
                movi r2, 0
                loop0 8, x39_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x39_skip
                addi r6, r6, 1
x39_skip:
                addi r7, r7, 1
x39_end:
                addi r8, r8, 1
x39_outer_end:
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                nop
                movi r5, 7
x40:            loop1 3, x40_outer_end
                movi r2, 0
                loop0 8, x40_end
                addi r2, r2, 1 | addi r3, r3, 1
                addi r4, r4, 1 | j x40_skip
                addi r6, r6, 1
x40_skip:
                addi r7, r7, 1
x40_end:
                addi r8, r8, 1
x40_outer_end:
                nop
interrupted:    lih i3, hi(0x00201000)
                movi r28, i3:lo(0x00201000) | movi r29, 1
                lih i3, 0x10000
                movi r30, i3:0x000 | nop | sw r29, [r28+0x014]
                lih i3, 0x00010
                movi r29, i3:0x000 | nop | sw r30, [r28+0x010]
                nop | sw r29, [r28+0x02c]
                nop | lw r29, [r28+0x014]
                movi r29, 1
                mtc status, r29
y0_0:           movi r14, 118 | movi r13, 0
y0_repeat:      call tick
y0_2:           nop
y0_3:           nop
y0_4:           nop
y0_5:           nop
y0_6:           nop
y0_7:           nop
y0_8:           nop
y0:             loop1 3, y0_outer_end
y0_inner:       loop0 5, y0_end
y0_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y0_b1:          addi r5, r5, 1
y0_b2:          addi r6, r6, 1 | addi r7, r7, 1
y0_b3:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y0_end:         addi r8, r8, 1
y0_outer_end:   nop
y0_17:          movi r27, 30
y0_spin:        addi r27, r27, -1
y0_19:          bne r27, r20, y0_spin
y0_20:          addi r14, r14, -1
y0_21:          bne r14, r20, y0_repeat
y1_0:           movi r14, 118 | movi r13, 0
y1_repeat:      call tick
y1_2:           nop
y1_3:           nop
y1_4:           nop
y1_5:           nop
y1_6:           nop
y1_7:           nop
y1_8:           movi r10, 5 | movi r11, 3
y1_9:           nop
y1:             loop1 r11, y1_outer_end
y1_inner:       loop0 r10, y1_end
y1_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y1_b1:          addi r5, r5, 1
y1_b2:          addi r6, r6, 1 | addi r7, r7, 1
y1_b3:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y1_end:         addi r8, r8, 1
y1_outer_end:   nop
y1_18:          movi r27, 29
y1_spin:        addi r27, r27, -1
y1_20:          bne r27, r20, y1_spin
y1_21:          addi r14, r14, -1
y1_22:          bne r14, r20, y1_repeat
y2_0:           movi r14, 118 | movi r13, 0
y2_repeat:      call tick
y2_2:           nop
y2_3:           nop
y2_4:           nop
y2_5:           nop
y2_6:           nop
y2_7:           nop
y2_8:           nop
y2_9:           nop
y2_10:          nop
y2:             loop1 3, y2_outer_end
y2_inner:       loop0 5, y2_end
y2_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y2_b1:          addi r5, r5, 1
y2_b2:          addi r6, r6, 1 | addi r7, r7, 1
y2_end:         addi r8, r8, 1
y2_outer_end:   nop
y2_18:          movi r27, 37
y2_spin:        addi r27, r27, -1
y2_20:          bne r27, r20, y2_spin
y2_21:          addi r14, r14, -1
y2_22:          bne r14, r20, y2_repeat
y3_0:           movi r14, 118 | movi r13, 0
y3_repeat:      call tick
y3_2:           nop
y3_3:           nop
y3_4:           nop
y3_5:           nop
y3_6:           nop
y3_7:           nop
y3_8:           movi r10, 5 | movi r11, 3
y3:             loop1 r11, y3_outer_end
y3_inner:       loop0 r10, y3_end
y3_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y3_b1:          addi r5, r5, 1
y3_b2:          addi r6, r6, 1 | addi r7, r7, 1
y3_end:         addi r8, r8, 1
y3_outer_end:   nop
y3_16:          movi r27, 37
y3_spin:        addi r27, r27, -1
y3_18:          bne r27, r20, y3_spin
y3_19:          addi r14, r14, -1
y3_20:          bne r14, r20, y3_repeat
y4_0:           movi r14, 118 | movi r13, 0
y4_repeat:      call tick
y4_2:           nop
y4_3:           nop
y4_4:           nop
y4_5:           nop
y4_6:           nop
y4_7:           nop
y4_8:           nop
y4_9:           nop
y4:             loop1 3, y4_outer_end
y4_inner:       loop0 5, y4_end
y4_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y4_end:         addi r8, r8, 1
y4_outer_end:   nop
y4_15:          movi r27, 52
y4_spin:        addi r27, r27, -1
y4_17:          bne r27, r20, y4_spin
y4_18:          addi r14, r14, -1
y4_19:          bne r14, r20, y4_repeat
y5_0:           movi r14, 118 | movi r13, 0
y5_repeat:      call tick
y5_2:           nop
y5_3:           nop
y5_4:           nop
y5_5:           nop
y5_6:           nop
y5_7:           nop
y5_8:           movi r10, 5 | movi r11, 3
y5_9:           nop
y5_10:          nop
y5_11:          nop
y5:             loop1 r11, y5_outer_end
y5_inner:       loop0 r10, y5_end
y5_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y5_b1:          addi r5, r5, 1
y5_end:         addi r8, r8, 1
y5_outer_end:   nop
y5_18:          movi r27, 44
y5_spin:        addi r27, r27, -1
y5_20:          bne r27, r20, y5_spin
y5_21:          addi r14, r14, -1
y5_22:          bne r14, r20, y5_repeat
y6_0:           movi r14, 118 | movi r13, 0
y6_repeat:      call tick
y6_2:           nop
y6_3:           nop
y6_4:           nop
y6_5:           nop
y6_6:           nop
y6_7:           nop
y6_8:           nop
y6_9:           nop
y6:             loop1 3, y6_end
y6_inner:       loop0 5, y6_end
y6_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y6_b1:          addi r5, r5, 1
y6_b2:          addi r6, r6, 1 | addi r7, r7, 1
y6_end:         nop
y6_16:          movi r27, 39
y6_spin:        addi r27, r27, -1
y6_18:          bne r27, r20, y6_spin
y6_19:          addi r14, r14, -1
y6_20:          bne r14, r20, y6_repeat
y7_0:           movi r14, 118 | movi r13, 1
y7_repeat:      call tick
y7_2:           nop
y7_3:           nop
y7_4:           nop
y7_5:           nop
y7_6:           nop
y7_7:           nop
y7_8:           movi r10, 5 | movi r11, 3
y7_9:           nop
y7_10:          nop
y7_11:          nop
y7:             loop1 r11, y7_outer_end
y7_inner:       loop0 r10, y7_end
y7_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y7_b1:          addi r5, r5, 1
y7_b2:          addi r6, r6, 1 | addi r7, r7, 1
y7_b3:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y7_end:         addi r8, r8, 1
y7_outer_end:   nop
y7_20:          movi r27, 29
y7_spin:        addi r27, r27, -1
y7_22:          bne r27, r20, y7_spin
y7_23:          addi r14, r14, -1
y7_24:          bne r14, r20, y7_repeat
y8_0:           movi r14, 118 | movi r13, 1
y8_repeat:      call tick
y8_2:           nop
y8_3:           nop
y8_4:           nop
y8_5:           nop
y8_6:           nop
y8_7:           nop
y8_8:           nop
y8:             loop1 3, y8_outer_end
y8_inner:       loop0 5, y8_end
y8_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y8_b1:          addi r5, r5, 1
y8_b2:          addi r6, r6, 1 | addi r7, r7, 1
y8_end:         addi r8, r8, 1
y8_outer_end:   nop
y8_16:          movi r27, 37
y8_spin:        addi r27, r27, -1
y8_18:          bne r27, r20, y8_spin
y8_19:          addi r14, r14, -1
y8_20:          bne r14, r20, y8_repeat
y9_0:           movi r14, 118 | movi r13, 0
y9_repeat:      call tick
y9_2:           nop
y9_3:           nop
y9_4:           nop
y9_5:           nop
y9_6:           nop
y9_7:           nop
y9_8:           movi r10, 5 | movi r11, 3
y9_9:           nop
y9:             loop1 r11, y9_outer_end
y9_inner:       loop0 r10, y9_end
y9_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y9_end:         addi r8, r8, 1
y9_outer_end:   nop
y9_15:          movi r27, 52
y9_spin:        addi r27, r27, -1
y9_17:          bne r27, r20, y9_spin
y9_18:          addi r14, r14, -1
y9_19:          bne r14, r20, y9_repeat
y10_0:          movi r14, 118 | movi r13, 1
y10_repeat:     call tick
y10_2:          nop
y10_3:          nop
y10_4:          nop
y10_5:          nop
y10_6:          nop
y10_7:          nop
y10_8:          nop
y10:            loop1 3, y10_end
y10_inner:      loop0 5, y10_end
y10_b0:         addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
y10_b1:         addi r5, r5, 1
y10_end:        nop
y10_14:         movi r27, 46
y10_spin:       addi r27, r27, -1
y10_16:         bne r27, r20, y10_spin
y10_17:         addi r14, r14, -1
y10_18:         bne r14, r20, y10_repeat
y11_0:          movi r14, 118 | movi r13, 0
y11_repeat:     call tick
y11_2:          nop
y11_3:          nop
y11_4:          nop
y11_5:          nop
y11_6:          nop
y11_7:          nop
y11_8:          nop
y11_9:          nop
y11:            loop1 3, y11_outer_end
y11_inner:      loop0 5, y11_end
y11_b0:         addi r2, r2, 1 | j y11_b1
y11_over:       addi r6, r6, 1
y11_b1:         addi r7, r7, 1
y11_end:        addi r8, r8, 1
y11_outer_end:  nop
y11_17:         movi r27, 45
y11_spin:       addi r27, r27, -1
y11_19:         bne r27, r20, y11_spin
y11_20:         addi r14, r14, -1
y11_21:         bne r14, r20, y11_repeat
y12_0:          movi r14, 118 | movi r13, 1
y12_repeat:     call tick
y12_2:          nop
y12_3:          nop
y12_4:          nop
y12_5:          nop
y12_6:          nop
y12_7:          nop
y12_8:          movi r10, 5 | movi r11, 3
y12_9:          nop
y12:            loop1 r11, y12_outer_end
y12_inner:      loop0 r10, y12_end
y12_b0:         addi r2, r2, 1 | j y12_b1
y12_over:       addi r6, r6, 1
y12_b1:         addi r7, r7, 1
y12_end:        addi r8, r8, 1
y12_outer_end:  nop
y12_17:         movi r27, 44
y12_spin:       addi r27, r27, -1
y12_19:         bne r27, r20, y12_spin
y12_20:         addi r14, r14, -1
y12_21:         bne r14, r20, y12_repeat
y13_0:          movi r14, 118 | movi r13, 0
y13_repeat:     call tick
y13_2:          nop
y13_3:          nop
y13_4:          nop
y13_5:          nop
y13_6:          nop
y13_7:          nop
y13_8:          nop
y13_9:          nop
y13:            loop1 3, y13_outer_end
y13_clear:      movi r9, 0 | movi r5, 3
y13_inner:      loop0 5, y13_end
y13_b0:         addi r9, r9, 1
y13_b1:         seq r3, r9, r5
y13_b2:         bne r3, r20, y13_b4
y13_b3:         addi r6, r6, 1
y13_b4:         addi r7, r7, 1
y13_end:        addi r8, r8, 1
y13_outer_end:  nop
y13_20:         movi r27, 15
y13_spin:       addi r27, r27, -1
y13_22:         bne r27, r20, y13_spin
y13_23:         addi r14, r14, -1
y13_24:         bne r14, r20, y13_repeat
y14_0:          movi r14, 118 | movi r13, 0
y14_repeat:     call tick
y14_2:          nop
y14_3:          nop
y14_4:          nop
y14_5:          nop
y14_6:          nop
y14_7:          nop
y14_8:          movi r10, 5 | movi r11, 3
y14_9:          nop
y14:            loop1 r11, y14_outer_end
y14_clear:      movi r9, 0 | movi r5, 3
y14_inner:      loop0 r10, y14_end
y14_b0:         addi r9, r9, 1
y14_b1:         seq r3, r9, r5
y14_b2:         bne r3, r20, y14_b4
y14_b3:         addi r6, r6, 1
y14_b4:         addi r7, r7, 1
y14_end:        addi r8, r8, 1
y14_outer_end:  nop
y14_20:         movi r27, 14
y14_spin:       addi r27, r27, -1
y14_22:         bne r27, r20, y14_spin
y14_23:         addi r14, r14, -1
y14_24:         bne r14, r20, y14_repeat
                lih i3, hi(tick)
                movi r12, i3:lo(tick)
                lih i3, hi(0x80000800)
                movi r29, i3:lo(0x80000800)
                jr r29
tick:           ret

        .org 0x80000800
z0_0:           movi r14, 118 | movi r13, 0
z0_repeat:      callr r12
z0_2:           nop
z0_3:           nop
z0_4:           nop
z0_5:           nop
z0_6:           nop
z0_7:           nop
z0:             loop1 3, z0_outer_end
z0_inner:       loop0 5, z0_end
z0_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
z0_b1:          addi r5, r5, 1
z0_b2:          addi r6, r6, 1 | addi r7, r7, 1
z0_end:         addi r8, r8, 1
z0_outer_end:   nop
z0_15:          movi r27, 37
z0_spin:        addi r27, r27, -1
z0_17:          bne r27, r20, z0_spin
z0_18:          addi r14, r14, -1
z0_19:          bne r14, r20, z0_repeat
z1_0:           movi r14, 118 | movi r13, 1
z1_repeat:      callr r12
z1_2:           nop
z1_3:           nop
z1_4:           nop
z1_5:           nop
z1_6:           nop
z1_7:           nop
z1_8:           movi r10, 5 | movi r11, 3
z1:             loop1 r11, z1_outer_end
z1_inner:       loop0 r10, z1_end
z1_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
z1_b1:          addi r5, r5, 1
z1_b2:          addi r6, r6, 1 | addi r7, r7, 1
z1_b3:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
z1_end:         addi r8, r8, 1
z1_outer_end:   nop
z1_17:          movi r27, 29
z1_spin:        addi r27, r27, -1
z1_19:          bne r27, r20, z1_spin
z1_20:          addi r14, r14, -1
z1_21:          bne r14, r20, z1_repeat
z2_0:           movi r14, 118 | movi r13, 0
z2_repeat:      callr r12
z2_2:           nop
z2_3:           nop
z2_4:           nop
z2_5:           nop
z2_6:           nop
z2_7:           nop
z2_8:           nop
z2_9:           nop
z2:             loop1 3, z2_outer_end
z2_inner:       loop0 5, z2_end
z2_b0:          addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
z2_end:         addi r8, r8, 1
z2_outer_end:   nop
z2_15:          movi r27, 52
z2_spin:        addi r27, r27, -1
z2_17:          bne r27, r20, z2_spin
z2_18:          addi r14, r14, -1
z2_19:          bne r14, r20, z2_repeat
n_27:           movi r14, 118 | movi r13, 0
n_repeat:       nop | sw r30, [r28+0x008]
n_29:           nop
n_30:           nop
n_31:           nop
n_32:           nop
n_33:           nop
n_34:           nop
n_35:           nop
n_36:           nop
n_37:           nop
n_38:           nop
n_39:           nop
n_40:           nop
n_41:           movi r27, 34
n_spin:         addi r27, r27, -1
n_43:           bne r27, r20, n_spin
n_44:           addi r14, r14, -1
n_45:           bne r14, r20, n_repeat
                trap 31
