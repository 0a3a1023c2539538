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
                trap 31
