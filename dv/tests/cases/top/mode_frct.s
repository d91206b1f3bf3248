; Fractional mode: products shifted left by one, the 0x8000 x 0x8000 corner under every overflow mode
        ld #0x8000, t0
        ld #0x8000, t1
        ld #0x4000, t2
        mpy t0, t1, a0                  ; 0x40000000, FRCT clear
        ld #0x4001, st1                 ; FRCT
        mpy t0, t1, a1                  ; 0x80000000: OV1, kept as 40 bits
        mpy t2, t2, a2
        mac t0, t1, a2
        ld #0x4005, st1                 ; FRCT, SATD
        mpy t0, t1, a3                  ; saturates to 0x7fffffff
        ld #0x400d, st1                 ; FRCT, SATD, M40
        mpy t0, t1, a0                  ; fits 40 bits
        rpt 255
        mac t0, t1, a0                  ; climbs to the 40-bit limit
        ld #0x4001, st1
        mpyr t2, t0, a1
        masr t2, t2, a1
halt:   b halt
