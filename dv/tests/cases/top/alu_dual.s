; Dual 16-bit add2, sub2, addsub and subadd on accumulators (0x09) and 32-bit memory (0x16), wrapping and saturating
        .data 0x0300
pair:   .word 0x7000, 0x7000, 0x8001, 0x0001, 0x0002, 0x8000
        .org 0
        lda r2, #pair
        ldl #0x70007000, a0
        ldl #0x10002000, a1
        mov a0, a2
        add2 a1, a2                     ; both lanes wrap, OV2 set
        mov a0, a3
        sub2 a1, a3
        mov a0, a2
        addsub a1, a2
        mov a0, a3
        subadd a1, a3
        add2 *r2+, a0                   ; 0x7000 + 0x7000 in both lanes
        sub2 *r2+, a1
        addsub *r2, a1
        subadd *r2(#-2), a3
        ld #0x4004, st1                 ; SATD set
        ldl #0x70007000, a0
        ldl #0x10002000, a1
        mov a0, a2
        add2 a1, a2                     ; both lanes saturate to 0x7fff
        ldl #0x80008000, a3
        sub2 a1, a3                     ; both lanes saturate to 0x8000
        lda r2, #pair
        add2 *r2+, a0
        addsub *r2+, a3
        subadd *sp(#0x302), a0
halt:   b halt
