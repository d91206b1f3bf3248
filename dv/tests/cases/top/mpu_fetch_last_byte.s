; User code runs up to the last byte of its program region: the final b halt ends on that byte at
; the end of a fetch word, and the bytes fetched past it are never used, so no packet faults
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1000
d:      .word 0x0001, 0x0203
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: from 0 to the last byte of halt
        st #halt+2, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1000, *(#MPU+4)           ; region 1: user data
        st #0x10ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        isync
        ld #0xc000, st1
        ld #0x1000, t0
        add #1, t0
        st t0, *(#0x1000)
        lda r1, #0x1001
        mac *r1+, t0, a0
        .align 4
        nop
halt:   b halt                          ; bytes 4k + 1 to 4k + 3
        ld #0xbad, t3

        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop
        .org VECTORS + 8 * 5
        ld #5, trn1
        b stop
        .org VECTORS + 8 * 6
        ld #6, trn1
        b stop
stop:   b stop
