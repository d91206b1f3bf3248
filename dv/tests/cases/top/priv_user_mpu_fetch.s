; DR-7: reti into user code with no MPU region: the first user fetch faults with slot 4
        .equ VECTORS, 0x4000
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #user, reta
        st #user, *(#0x7e00)
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)          ; UM set, INTM clear
        reti
        ld #0xbad, t3
user:   ld #0xbad, t3                   ; never runs
halt:   b halt

        .org VECTORS + 8 * 4
        mov reta, t2
        b halt
        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt
