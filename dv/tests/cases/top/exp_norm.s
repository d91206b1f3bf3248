; exp and norm over positive, negative, zero and 40-bit values
        ld #0x4010, st1                 ; SXMD set
        ld #1, a0
        exp a0, t0
        norm a0, a1, t1
        ld #-1, a0
        exp a0, t0
        norm a0, a1, t1
        ld #0, a0
        exp a0, t2
        norm a0, a2, t2
        ldl #0x40000000, a0
        exp a0, t0
        ldl #0x7fffffff, a0
        sfta a0, #4, a0                 ; bits above 31 in use
        exp a0, t3
        norm a0, a3, t3
        ldl #0xc0000000, a0
        norm a0, a3, t2
        ld #0x0123, a0
        norm a0, a0, t0
halt:   b halt
