        .org 0
        .entry start
start:          j main

; Trap vector: spin once the program has ended
        .org 0x400
halt:           j halt

        .org 0x800
main:           movi r20, 0 | movi r10, 1023 | movi r11, 1024
                movi r9, 2000

; Register counts at the edge of the ten bits that fetch keeps
k1023_short:    loop0 r10, k1023_short_end
                addi r2, r2, 1
k1023_short_end:
                nop
k1024_short:    loop0 r11, k1024_short_end
                addi r2, r2, 1
k1024_short_end:
                nop
k1023_long:     loop0 r10, k1023_long_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
k1023_long_end:
                nop
k1024_long:     loop0 r11, k1024_long_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
k1024_long_end:
                nop
k1024_wide:     loop0 r11, k1024_wide_end
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
                addi r2, r2, 1 | addi r3, r3, 1 | addi r4, r4, 1
                addi r5, r5, 1
                addi r6, r6, 1 | addi r7, r7, 1
k1024_wide_end:
                nop
k2000_short:    loop0 r9, k2000_short_end
                addi r2, r2, 1
k2000_short_end:
                nop
o1023:          loop1 r10, o1023_end
                loop0 2, o1023_inner_end
                addi r2, r2, 1
o1023_inner_end:
                addi r8, r8, 1
o1023_end:
                nop
o1024:          loop1 r11, o1024_end
                loop0 2, o1024_inner_end
                addi r2, r2, 1
o1024_inner_end:
                addi r8, r8, 1
o1024_end:
                nop

; MTC to a count while its loop runs, in the fourth pass
                movi r2, 0 | movi r5, 4 | movi r12, 3
m_raise:        loop0 20, m_raise_end
                addi r2, r2, 1
                seq r3, r2, r5
                beq r3, r20, m_raise_skip
                mtc lc0, r12
m_raise_skip:
                addi r6, r6, 1
m_raise_end:
                nop
                movi r2, 0 | movi r12, 0
m_stop:         loop0 20, m_stop_end
                addi r2, r2, 1
                seq r3, r2, r5
                beq r3, r20, m_stop_skip
                mtc lc0, r12
m_stop_skip:
                addi r6, r6, 1
m_stop_end:
                nop
                movi r2, 0 | movi r12, 6
m_unknown:      loop0 r11, m_unknown_end
                addi r2, r2, 1
                seq r3, r2, r5
                beq r3, r20, m_unknown_skip
                mtc lc0, r12
m_unknown_skip:
                addi r6, r6, 1
m_unknown_end:
                nop
                movi r2, 0 | movi r5, 2 | movi r12, 1
m_outer:        loop1 6, m_outer_end
                addi r2, r2, 1
                loop0 3, m_outer_inner_end
                addi r7, r7, 1
m_outer_inner_end:
                seq r3, r2, r5
                beq r3, r20, m_outer_skip
                mtc lc1, r12
m_outer_skip:
                addi r6, r6, 1
m_outer_end:
                nop

; An MTC in the last bundle of a body takes no back edge, so the loop is left
; after one pass with LC0 still set
                movi r12, 7
m_last:         loop0 3, m_last_end
                addi r2, r2, 1
                mtc lc0, r12
m_last_end:
                mfc r13, lc0
                trap 31
