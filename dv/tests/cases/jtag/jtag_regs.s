; DU and AGU registers written over JTAG while halted at a breakpoint, read by the packets right
; behind the resume or a step: a0 in its three parts, t0, trn0 and st0 in the DU, r2, r3, c,
; bk2, bsa2, bkc, bsac and st2 in the AGU. The loop's first packet, whose address the table at
; PCS gives the testbench, reads the pointers and the circular registers in AD, and the packets
; behind it read the rest in X and R. The testbench writes STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ PCS, 0x3f80
        .equ OUT, 0x1600
        .data 0x1500
d:      .word 0x1501, 0x1502, 0x1503, 0x1504, 0x1505, 0x1506, 0x1507, 0x1508
        .word 0x1509, 0x150a, 0x150b, 0x150c, 0x150d, 0x150e, 0x150f, 0x1510
        .data PCS
        .word loop
        .org 0
        lda r2, #d
        lda r3, #d + 8
        ld #d, c
        ld #d, bsa2
        ld #16, bk2
        ld #d, bsac
        ld #16, bkc
        ld #0x0004, st2
        ld #1, t0
        ld #d + 8, bsa3
        ld #8, bk3
        lda r1, #OUT
        ld #32, bk1
        ld #OUT, bsa1
        ldl #0x00012345, a0
loop:   mpy *r2+, *c+%, a1
        ld *r3+t0%, t2
        add a0, a1
        bcc tc1, flag
        st trn0, *r1+%
flag:   mov t0, trn1
        stl a1, *r1+%
        st t2, *r1+%
        mov st0, t3
        mov t2, trn0
        ld *(#STOP), t3
        bcc.z t3, loop
halt:   b halt
