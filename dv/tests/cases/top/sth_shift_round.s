; sth: high half with shift, rounding and saturation
        lda r1, #0x0600
        ldl #0x12348000, a0
        sth a0, *r1+
        sth a0, *r1+, rnd
        sth a0, *r1+, #4
        sth a0, *r1+, #-4
        sth a0, *r1+, #15, rnd
        sth a0, *r1+, #-16
        ldl #0x7fff8000, a1
        sth a1, *r1+, rnd               ; rounds past the 32-bit range
        ld #0x4004, st1                 ; SATD set
        sth a1, *r1+, rnd               ; saturates first
        sth a1, *r1+, #1
        ldl #0x80000000, a2
        sth a2, *r1+, #1
        ld #0x4006, st1                 ; SATD and convergent rounding
        ldl #0x00018000, a3
        sth a3, *r1+, rnd
        ldl #0x00028000, a3
        sth a3, *r1+, rnd
        sth a3, *r1(#2), #2, rnd        ; long form
halt:   b halt
