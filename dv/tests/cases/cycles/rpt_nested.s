; rpt 63 inside two rptb levels, every body held in the queue
        .data 0x3600
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #8, bk1
        ld #x, bsa1
        lda r1, #x
        ld #3, t2
        nop
        nop
        nop
        nop
        rptb 3, outer_end
outer:  add #1, t0
        rptb 2, inner_end
        add #1, t1
        rpt 63
        mac *r1+%, t2, a0
        add #1, t3
inner_end:
        add #1, a1
        add #1, a2
outer_end:
        add #1, a3
after:  nop
        nop
halt:   b halt
