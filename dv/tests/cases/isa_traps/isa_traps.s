        .org 0
        .entry start
start:  lih i0, 0x00100 | lih i1, 0x00300 | movi r20, 0
        movi r1, i0:0 | movi r2, i1:0 | movi r3, 0x55

        movi r26, resume0
        . | lw r10, [r1+2]
resume0:
        movi r26, resume1
        . | sw r3, [r1+6]
resume1:
        movi r26, resume2
        . | ld r10, [r1+4]
resume2:
        movi r26, resume3
        . | lh r10, [r1+1]
resume3:
        movi r26, resume4
        . | lw r10, [r2+0]
resume4:
        movi r26, resume5
        . | sw r3, [r20+0x40]
resume5:
        movi r26, resume6
        addi r11, r11, 1 | sw r3, [r1+0] | lw r12, [r1+1]
resume6:
        movi r26, resume7
        trap 5
resume7:
        movi r26, resume8
        addi r13, r13, 1 | mul r14, r3, r3 | trap 17
resume8:
        movi r26, resume9
        bkpt
resume9:
        movi r26, resume10
        . | lw r10, [r1+0] | sw r3, [r1+3]
resume10:
        movi r26, resume11
        . | lbu r10, [r2+0] | sb r3, [r20+0]
resume11:
        movi r26, resume12
        . | sd r2, [r1+4]
resume12:
        movi r26, resume13 | movi r25, 2
        mtc status, r25
        mfc r10, cause
resume13:
        movi r26, resume14
        .bundle {0,0} add r10, r1, r1 | {0,0} add r11, r1, r1 | {0,0} add r12, r1, r1
resume14:
        movi r26, resume15
        .bundle {1,0} add r10, r1, r1 | {1,1} add r11, r1, r1
resume15:
        movi r26, resume16
        .bundle {0,1} lw r10, [r1+0]
resume16:
        movi r26, resume17
        .bundle {0,0} add r10, r1, r1 | {0,1} add r10, r2, r2
resume17:
        movi r26, resume18
        .bundle {0,1} 0x3e000000
resume18:
        movi r26, resume19 | lih i3, 0x00008
        movi r27, i3:0
        jr r27
resume19:
        movi r26, resume20
        jr r2
resume20:
        trap 31

        .org 0x400
; Resume at r26, which every faulting bundle sets beforehand
handler:
        mfc r21, cause
        mfc r22, faddr
        mfc r23, epc
        mfc r24, tstatus
        mtc tstatus, r20
        mtc epc, r26
        rte
