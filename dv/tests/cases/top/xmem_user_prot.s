; User-mode loads and stores through the window under an MPU data region that grants user read
; and write over 0xC000 to 0xC0FF: AxPROT bit 0 is clear for them and set for supervisor ones.
; A user store beside the region faults with slot 6 and reaches no bus.
        .equ VECTORS, 0x4000
        .equ XPAGE, 0x8300
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #5, t0
        st t0, *(#XPAGE)
        st #user, *(#MPU)               ; region 0: the user code
        st #user_end, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)           ; enable, program space, SX and UX
        st #0xc000, *(#MPU+4)           ; region 1: window words 0xC000 to 0xC0FF
        st #0xc0ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc036, *(#MPU+7)           ; enable, data space, SR, SW, UR, UW
        st #0x1111, *(#0xc010)          ; supervisor
        ldl #0x22223333, a1
        stl a1, *(#0xc012)
        ld #user, reta
        ld #0, cfct
        st #user, *(#0x7e00)            ; frame: reta, cfct, st1 with UM set
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)
        isync
        reti
        .org 0x0100
user:   ld *(#0xc010), t0
        st t0, *(#0xc011)
        ldl *(#0xc012), a0
        stl a0, *(#0xc014)
        lda r1, #0xc020
        st t0, *r1+
        ld *(#0xc0ff), t1
        st t1, *(#0xc100)               ; beside the region: slot 6
        ld #0xbad, t3
user_end: nop
halt:   b halt

slot6:  ld #6, trn1
        ld *(#0xc011), t2               ; supervisor again
        ldl *(#0xc014), a2
        b halt

        .org VECTORS + 8 * 6
        b slot6
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 4
        ld #4, trn1
        b halt
        .org VECTORS + 8 * 5
        ld #5, trn1
        b halt
