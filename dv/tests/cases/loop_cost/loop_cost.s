        .org 0
        .entry start
start:          j main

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
                trap 31
