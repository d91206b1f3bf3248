; Two stores of one packet: on one bank W takes two cycles, on two banks one
        .org 0
        lda r1, #0x3400
        lda r2, #0x3402
        lda r3, #0x3401
        ld #5, t0
        ld #6, t1
        nop
        nop
        nop
before: nop
one:    st t0, *r1 || st t1, *r2
two:    st t0, *r1 || st t1, *r3
        nop
last:   nop
halt:   b halt
