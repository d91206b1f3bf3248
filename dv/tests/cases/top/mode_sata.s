; AU saturation: add, sub, neg and sfta at both 16-bit limits, in the X form and the address-stage form
        ld #0x7fff, t0
        ld #1, t1
        add t1, t0                      ; wraps to 0x8000
        ld #0x8000, t2
        neg t2, t2                      ; wraps to 0x8000
        ld #0x4020, st1                 ; SATA
        ld #0x7fff, t0
        add t1, t0
        ld #0x8000, t2
        sub t1, t2
        neg t2, t3
        ld #0x4000, t3
        sfta t1, t3                     ; 0x8000 saturates to 0x7fff
        ld #-0x4000, t3
        ld #2, t1
        sfta t1, t3                     ; saturates to 0x8000
        ld #-1, t1
        sfta t1, t3                     ; right shift never saturates
        add #0x7fff, t3
        sub #0x7fff, t3
        lda r1, #0x7ff0
        aadd #0x20, r1                  ; address-stage add saturates too
        lda r2, #0x8000
        asub #1, r2
        aneg r2, r3
        and t1, t0                      ; logic unaffected
        ld #0x4000, st1
        lda r1, #0x7ff0
        aadd #0x20, r1
halt:   b halt
