; User mode: a write to st1 keeps INTM and UM, a trap enters and returns, and a write to vbr faults (slot 3)
        .equ VECTORS, 0x4000
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#0x8180)               ; MPU region 0: whole ITCM, user execute
        st #0x7fff, *(#0x8181)
        st #0, *(#0x8182)
        st #0x8009, *(#0x8183)
        ld #user, reta
        st #user, *(#0x7e00)
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)
        isync                           ; program region in force before the user fetch
        reti
user:   ld #0x0011, st1                 ; FRCT and SXMD change, INTM and UM do not
        mov st1, t0
        trap                            ; supervisor handler, back to user
        mov st1, t1
        ld #0, vbr                      ; supervisor only: slot 3
        ld #0xbad, t3
halt:   b halt

        .org VECTORS + 8 * 11
        mov st1, t2
        add #1, r1
        reti
        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt
        .org VECTORS + 8 * 4
        ld #4, trn1
        b halt
