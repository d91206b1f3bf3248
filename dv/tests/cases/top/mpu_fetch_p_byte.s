; A pairable instruction ends on the last byte of the user program region: decode reads the next
; byte for its P bit, and that byte is denied, so the packet faults with slot 4 and changes nothing
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: from 0 to the last byte of edge
        st #edge+3, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        isync
        ld #0xc000, st1
        ld #0x1111, t0
        .align 4
edge:   ld #0x2222, t1                  ; a whole fetch word, the next word is outside
        ld #0x3333, t2
halt:   b halt

        .org VECTORS + 8 * 4
        mov reta, t3
        b stop
stop:   b stop
