        .org 0
        .entry start
start:  movi r1, 5 | movi r2, -3 | movi r3, 5
        movi r10, 0 | movi r11, 0 | movi r12, 0

        beq r1, r3, t0
        addi r10, r10, 1
t0:     beq r1, r2, t1
        addi r10, r10, 2
t1:     bne r1, r2, t2
        addi r10, r10, 4
t2:     bne r1, r3, t3
        addi r10, r10, 8
t3:     blt r2, r1, t4
        addi r10, r10, 16
t4:     blt r1, r2, t5
        addi r10, r10, 32
t5:     bge r1, r3, t6
        addi r10, r10, 64
t6:     bge r2, r1, t7
        addi r10, r10, 128
t7:     bltu r1, r2, t8
        addi r10, r10, 256
t8:     bltu r2, r1, t9
        addi r10, r10, 512
t9:     bgeu r2, r1, t10
        addi r10, r10, 1024
t10:    bgeu r1, r2, t11
        addi r11, r11, 1

; A counted backward loop with the branch in a three-slot bundle
t11:    movi r4, 10
back:   addi r11, r11, 3 | addi r4, r4, -1 | j fwd
        addi r11, r11, 100
fwd:    add r12, r12, r11 | movi r5, 0 | bne r4, r5, back

; Calls, returns and indirect jumps
        call leaf
        add r13, r31, r12
        movi r6, leaf2
        callr r6
        movi r7, done
        jr r7
        addi r13, r13, 77
done:   movi r8, 3
again:  addi r8, r8, -1 | call leaf
        movi r9, 0 | . | bne r8, r9, again
        trap 31

leaf:   addi r12, r12, 1
        ret
leaf2:  addi r12, r12, 10 | mfc r14, status
        ret

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
