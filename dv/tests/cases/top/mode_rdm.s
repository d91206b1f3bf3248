; Biased and convergent rounding on ties (bits 15:0 = 0x8000) through mpyr, macr, rnd and sth
        .data 0x1600
v:      .word 0x8000, 0x0001, 0x8000, 0x0002, 0x8000, 0xffff, 0x7fff, 0x8001
        .org 0
        ld #3, t0
        ld #0x8000, t1
        ld #1, t2
        mpyr t0, t1, a0                 ; -0x18000 biased
        mpyr t2, t1, a1                 ; -0x8000 biased
        ldl *(#v), a2
        rnd a2, a2
        ldl *(#v+2), a3
        rnd a3, a3
        ldl *(#v+4), a3
        sth a3, *(#0x1610), rnd
        ld #0x4002, st1                 ; convergent
        mpyr t0, t1, a0                 ; -0x18000 rounds to -0x20000
        mpyr t2, t1, a1
        ldl *(#v), a2
        rnd a2, a2                      ; 0x18000 rounds to 0x20000
        ldl *(#v+2), a3
        rnd a3, a3                      ; 0x28000 rounds to 0x20000
        ldl *(#v+4), a3
        sth a3, *(#0x1611), rnd
        ldl *(#v+6), a0
        rnd a0, a0                      ; not a tie
        ld #0x4003, st1                 ; convergent and FRCT
        ld #0x4000, t3
        mpyr t2, t3, a1                 ; 0x8000 rounds to 0
        macr t2, t3, a1
        ld #0x4001, st1                 ; biased and FRCT
        mpyr t2, t3, a2                 ; 0x8000 rounds to 0x10000
halt:   b halt
