; Back-to-back MACs into one accumulator, each taking the previous sum by forwarding
        .data 0x3400
x:      .word 0x1000, 0x2000, 0x3000, 0x4000, 0x7fff, 0x8000, 0x0100, 0xff00
        .data 0x5400
h:      .word 0x0800, 0x1000, 0x7fff, 0x8000, 0x0001, 0xffff, 0x4000, 0xc000
        .org 0
        lda r1, #x
        lda r2, #x
        lda r3, #x+1
        ld #h, c
        ld #0x1234, t0
        ld #0x4321, t1
        nop
        nop
        nop
        nop
        nop
first:  mpy t0, t1, a0
        mac t0, t1, a0
        mac t1, t0, a0
        mas t0, t0, a0
        mac *r1+, *c+, a0
        macr *r1+, *c+, a0
        mac t0, t1, a0 || mac t1, t0, a1
        mac t0, t1, a0 || mac t1, t0, a1
        mac2 a0, a1, *r2+, *r3+, *c+
        mac2 a0, a1, *r2+, *r3+, *c+
        mas2 a0, a1, *r2-, *r3-, *c-
last:   mac t0, t1, a0
        nop
halt:   b halt
