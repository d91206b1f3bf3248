; User access to the core registers through the register window under the MPU: a granted read
; returns the register, a granted write of st1 keeps INTM and UM, window words outside every user
; region fault with slots 5 and 6, and a window store to ssp or vbr faults with slot 3 inside or
; outside a region, because the privilege fault ranks above the MPU
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x8000, *(#MPU+4)           ; region 1: a0 to st1, user read and write
        st #0x802d, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        ld #0x1234, t0
        isync
        ld #0xc000, st1
        ld *(#0x8008), t1               ; t0 low half
        ld *(#0x8002), t2               ; a1 low half
        ld #0x0011, t3
        st t3, *(#0x802c)               ; st1: FRCT and SXMD change, INTM and UM do not
        ld *(#0x802c), t2
        st t0, *(#0x8024)               ; ssp: supervisor only, slot 3
        ld *(#0x8030), t3               ; st2 is outside region 1: slot 5
        st t0, *(#0x8030)               ; slot 6
        st t0, *(#0x8052)               ; vbr outside region 1: slot 3
        ld #0x600d, a3
halt:   b halt

        .org VECTORS + 8 * 5
        add #1, r6
        b skip
        .org VECTORS + 8 * 6
        add #1, r7
        b skip
        .org VECTORS + 8 * 3
        add #1, r5
        b skip
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop

; every faulting packet above is five bytes long
        .org 0x4100
skip:   mov reta, a2
        add #5, a2
        mov a2, reta
        reti
stop:   b stop
