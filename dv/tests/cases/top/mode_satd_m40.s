; DU overflow corners of add, sub, neg, abs, rnd and mac under SATD and M40, with sticky OV flags
        ldl #0x7fffffff, a0
        ld #1, a1
        ld #0x4000, st1                 ; SATD clear, M40 clear
        mov a0, a2
        add a1, a2                      ; OV2, wraps within 40 bits
        ldl #0x80000000, a3
        ld #0x4010, st1
        ldl #0x80000000, a3             ; -2^31
        neg a3, a3                      ; OV3
        ld #0, st0                      ; clears the sticky flags
        ld #0x4004, st1                 ; SATD, M40 clear
        mov a0, a2
        add a1, a2                      ; saturates to 0x007fffffff
        ldl #0x80000000, a3
        sub a1, a3                      ; saturates to 0xff80000000
        neg a3, a2
        abs a3, a1
        ldl #0x7fffffff, a0
        rnd a0, a0                      ; rounding overflows
        ld #0x400c, st1                 ; SATD, M40
        ldl #0x7fffffff, a0
        ld #1, a1
        add a1, a0                      ; fits 40 bits
        sfta a0, #8, a0                 ; 0x7fffffff00: fits
        add a0, a0                      ; saturates to 0x7fffffffff
        neg a0, a1
        sub a0, a1                      ; saturates to 0x8000000000
        ld #0x4008, st1                 ; M40, SATD clear
        ldl #0x7fffffff, a2
        sfta a2, #8, a2
        add a2, a2                      ; wraps at 40 bits, OV2
        abs a1, a3                      ; abs of -2^39 overflows
        ld #0x4014, st1                 ; SATD, SXMD, M40 clear
        ld #0x7fff, t0
        ld #0x7fff, t1
        ldl #0x7fff0000, a3
        mac t0, t1, a3                  ; MAC result saturates
        mas t0, t1, a3
        ldl #0x80000000, a2
        mas t0, t1, a2                  ; saturates low
halt:   b halt
