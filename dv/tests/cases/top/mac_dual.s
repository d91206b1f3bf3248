; Dual MAC forms mpy2, mac2, mas2 with and without rounding, sharing one coefficient read
        .data 0x0900
x:      .word 0x1000, 0x2000, 0x3000, 0x4000, 0x8000, 0x7fff, 0x0001, 0xffff
        .data 0x2900
h:      .word 0x4000, 0xc000, 0x7fff, 0x8000, 0x0800, 0xf800, 0x0001, 0x2000
        .org 0
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        ld #2, t0
        ld #2, t1
        mpy2 a0, a1, *r2+t0, *r3+t1, *c+
        mac2 a0, a1, *r2+t0, *r3+t1, *c+
        mas2 a0, a1, *r2+t0, *r3+t1, *c+
        mac2r a0, a1, *r2-, *r3-, *c-
        mpy2r a2, a3, *r2, *r3, *c
        mas2r a3, a2, *r2-t0, *r3-t1, *c+t0
        mac2 a1, a0, *r2, *r3, *c
        ld #0x4001, st1                 ; FRCT set
        mpy2 a2, a3, *r2+, *r3+, *c+
        mac2r a2, a3, *r2+, *r3+, *c+
halt:   b halt
