        .equ FLAG, 0x00101000
        .org 0
        .entry start
start:  lih i0, hi(FLAG)
        movi r24, i0:lo(FLAG) | movi r14, 0x5a

; Spins until the debugger moves DPC to done
spin:   addi r1, r1, 1
        j spin

done:   . | sw r14, [r24+0]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
