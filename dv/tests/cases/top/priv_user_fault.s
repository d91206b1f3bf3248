; DR-7: reti into user code (MPU region grants user execute), which then runs di: privilege fault, slot 3
        .equ VECTORS, 0x4000
        .equ MPU_LO0, 0x8180
        .equ MPU_HI0, 0x8181
        .equ MPU_EXT0, 0x8182
        .equ MPU_ATTR0, 0x8183
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #user, *(#MPU_LO0)           ; program region over the user code
        st #user_end, *(#MPU_HI0)
        st #0, *(#MPU_EXT0)
        st #0x8009, *(#MPU_ATTR0)       ; enable, program space, SX and UX
        ld #user, reta
        ld #0, cfct
        st #user, *(#0x7e00)            ; frame: reta, cfct, st1 with UM set
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0xc000, *(#0x7e03)
        isync                           ; program region in force before the user fetch
        reti
        .org 0x0100
user:   ld #5, t0
        add #1, t0
        di                              ; supervisor only
        ld #0xbad, t3
user_end: nop
halt:   b halt

        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt
        .org VECTORS + 8 * 4
        ld #4, trn1
        b halt
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
