; Three ITCM words hold uncorrectable codes. Word U follows a 4-byte b.l that jumps back, so
; fetch reads it ahead but no packet uses it. A packet that straddles into word S, and later a
; packet at word V, fault with slot 9. The handler reads the capture and CNT_ITCM_U, which must
; name S and count 1 after the first fault, and name V and count 2 after the second.
; bench: +itcm_ecc=2000,2030,2040
        .equ VECTORS, 0x1000
        .equ FE_STATUS, 0x8200
        .equ FE_ADDR_LO, 0x8201
        .equ FE_ADDR_HI, 0x8202
        .equ FE_CLEAR, 0x8204
        .equ CNT_ITCM_U, 0x8211
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #6, t1
        ld #0, a1
        b.l loop
halt:   b halt

        .org VECTORS + 8 * 9
        b.l ecc

ecc:    ld *(#FE_STATUS), t0
        ld *(#FE_ADDR_LO), t2
        ld *(#FE_ADDR_HI), t3
        ld *(#CNT_ITCM_U), a0
        st #1, *(#FE_CLEAR)
        add #1, a1
        ld *(#FE_STATUS), t0
        bcc.nz t1, halt
        ld #1, t1
        b.l 0x2040                      ; V

        .org 0x1ff0
loop:   add #1, a2
        sub #1, t1
        bcc.z t1, leave
        b.l loop                        ; 0x1ffc to 0x1fff, U follows

        .org 0x2010
leave:  b.l straddle

        .org 0x202e
straddle:
        ld #0x1234, a3                  ; 0x202e to 0x2031, its last two bytes in S
        ld #0xdead, t3
        b halt
