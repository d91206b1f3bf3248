; A counted loop closed by bcc.nz on an accumulator, taken 15 times and falling through once
        .org 0
        ld #16, a0
        lda r1, #0x0200
        nop
        nop
        nop
        nop
loop:   sub #1, a0
        add #1, t1
        st t1, *r1+
branch: bcc.nz a0, loop
after:  nop
        nop
halt:   b halt
