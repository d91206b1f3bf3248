; rpt 63 inside two rptb levels; the innermost packet runs 4 x 3 x 64 times
        .data 0x3600
x:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #8, bk1
        ld #x, bsa1
        lda r1, #x
        ld #3, t2
        rptb 3, o_end
        add #1, t0
        rptb 2, i_end
        add #1, t1
        rpt 63
        mac *r1+%, t2, a0
        add #1, r2
i_end:  add #1, r3
        mov brc0, r4
o_end:  add #1, r5
        mov brc0, r6
        mov brc1, r7
halt:   b halt
