; A block-repeat body whose last packet is repeated by rpt, at both levels, and an inner body of one packet
        .data 0x3700
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #8, bk2
        ld #x, bsa2
        lda r2, #x
        rptb 2, end0
        add #1, t0
        rpt 3
end0:   mac *r2+%, t0, a0               ; loops back after its fourth run
        rptb 1, o_end
        add #1, t1
        rptb 4, i_end
        rpt 1
i_end:  add #1, t2                      ; inner last packet repeated
        rpt 2
o_end:  add #1, t3                      ; outer last packet repeated, both levels end in turn
        rptb 5, one
one:    add #1, r3                      ; one-packet body
        rptb 2, one_r
        rpt 1
one_r:  add #1, r4
halt:   b halt
