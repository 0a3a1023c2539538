        .org 0
        .entry start
start:  lih i0, 0x80000 | lih i1, 0x7ffff | lih i2, 0x12345
        movi r1, i0:0 | movi r2, i1:0xfff | movi r3, -1
        movi r4, 1 | movi r5, i2:0x678 | movi r6, 31
        movi r7, 32 | movi r8, -5 | movi r9, 0

; Register forms
        add r10, r1, r3 | sub r11, r1, r4 | and r12, r5, r3
        or r13, r1, r4 | xor r14, r5, r3 | andn r15, r5, r2
        sll r16, r5, r6 | srl r17, r1, r6 | sra r18, r1, r6
        sll r19, r5, r7 | srl r20, r3, r4 | sra r21, r3, r7
        min r22, r1, r2 | max r23, r1, r2 | minu r24, r1, r2
        maxu r25, r1, r2 | min r26, r3, r9 | maxu r27, r3, r9
        adds r10, r2, r4 | adds r11, r1, r3 | adds r12, r2, r5
        subs r13, r1, r4 | subs r14, r2, r3 | subs r15, r5, r1
        seq r16, r1, r1 | sne r17, r1, r2 | slt r18, r1, r2
        sltu r19, r1, r2 | sge r20, r3, r9 | sgeu r21, r3, r9
        seq r22, r9, r4 | slt r23, r2, r1 | sge r24, r1, r1

; Bi-directional shifts by register
        movi r6, -1 | movi r7, -32 | movi r8, 31
        shb r10, r5, r6 | shb r11, r5, r7 | shb r12, r5, r8
        shb r13, r1, r8 | shb r14, r2, r4 | shb r15, r3, r7
        movi r6, 0x3f | movi r7, -31 | movi r8, 0x20
        shb r16, r5, r6 | shb r17, r1, r7 | shb r18, r2, r8
        movi r6, 3 | movi r7, -3 | movi r8, 5
        shb r19, r8, r7 | shb r20, r4, r6 | shb r21, r3, r4

; Short immediate forms
        slli r10, r5, 31 | srli r11, r1, 1 | srai r12, r1, 1
        slli r13, r5, 0 | srli r14, r3, 31 | srai r15, r3, 17
        shbi r16, r5, -1 | shbi r17, r5, -32 | shbi r18, r5, 31
        shbi r19, r1, 1 | shbi r20, r2, -16 | shbi r21, r8, -1
        sat r22, r5, 16 | sat r23, r1, 16 | sat r24, r2, 8
        sat r25, r5, 32 | sat r26, r3, 1 | sat r27, r8, 2
        abs r10, r1 | abs r11, r3 | abs r12, r2

; Immediates, sign, zero and fused
        addi r13, r1, -1 | andi r14, r3, zx:0xfff | ori r15, r9, -2048
        xori r16, r5, 2047 | slti r17, r1, 0 | sltiu r18, r1, -1
        slti r19, r4, i2:0x678 | sltiu r20, r9, 0 | addi r21, r5, i0:0x001
        movi r22, zx:0x800 | movi r23, -2048 | movi r24, i1:0x000
        andi r25, r3, i2:0x000 | ori r26, r9, i0:0x800 | xori r27, r3, zx:0x0

; Back-to-back dependent chain across all three slots
        add r1, r1, r3 | add r2, r2, r4 | add r3, r3, r4
        add r1, r1, r2 | sub r2, r2, r3 | xor r3, r3, r1
        add r1, r1, r2 | sub r2, r2, r3 | xor r3, r3, r1
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
