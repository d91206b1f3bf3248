; Run-control program: nested block repeats around an rpt, a dual MAC, a counted branch loop,
; a call, stores, and idle at the end
        .data 0x0900
x:      .word 0x1000, 0x2000, 0x3000, 0x4000, 0x8000, 0x7fff, 0x0001, 0xffff
        .data 0x2900
h:      .word 0x4000, 0xc000, 0x7fff, 0x8000, 0x0800, 0xf800, 0x0001, 0x2000
        .data 0x3600
y:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .org 0
        ld #0x7f00, sp
        ld #8, bk1
        ld #y, bsa1
        lda r1, #y
        ld #3, t2
        rptb 2, o_end
        add #1, t0
        rptb 1, i_end
        add #1, t1
        rpt 4
        mac *r1+%, t2, a0
        add #1, r2
i_end:  add #1, r3
        mov brc0, r4
o_end:  add #1, r5
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        ld #2, t0
        ld #2, t1
dmac:   mpy2 a2, a3, *r2+t0, *r3+t1, *c+
        mac2 a2, a3, *r2+t0, *r3+t1, *c+
        lda r4, #0x3700
        ld #3, t3
loop:   stl a2, *r4+
        sub #1, t3
        bcc.ne t3, loop
        call sub
        add #1, r7
        st t0, *r4+
        st #0x0071, *(#0x8100)
        idle
        add #1, r7
        st #0x0000, *(#0x8100)
halt:   b halt
sub:    add #1, r6
        st t1, *r4+
        ret
