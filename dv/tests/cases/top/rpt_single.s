; Single repeat: counts 0, 63 and 255, a repeated pair, rpt paired first, a repeated packet stepping pointers
        .data 0x3500
x:      .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
        .org 0
        ld #16, bk1
        ld #x, bsa1
        lda r1, #x
        rpt 0
        add #1, t0
        rpt 63
        add #1, t1
        rpt 255
        mac *r1+%, t1, a0
        rpt 3
        add t0, t2 || ld *r1+%, t3      ; repeated pair
        rpt 4 || add a0, a1             ; the packet after this one runs 5 times
        add #1, r2
        lda r3, #0x3520
        rpt 7
        st r2, *r3+
        rpt 2
        mov rptc, r4                    ; rptc while the packet repeats
        mov rptc, r5                    ; and after
        rpt 1
        mpy2 a2, a3, *r1+%, *r3-, *c
halt:   b halt
