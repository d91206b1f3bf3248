; Fetch is checked under the mode of the packet: user code runs in a user-only region, a trap
; enters a handler in a supervisor-only region and reti returns to user code, a user jump into
; supervisor-only code faults with slot 4, and so does a supervisor jump into user-only code
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: this code, supervisor only
        st #0x00ff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8008, *(#MPU+3)
        st #0x0100, *(#MPU+4)           ; region 1: user code, user only
        st #0x01ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0x8001, *(#MPU+7)
        st #VECTORS, *(#MPU+8)          ; region 2: handlers, supervisor only
        st #VECTORS+0x1ff, *(#MPU+9)
        st #0, *(#MPU+10)
        st #0x8008, *(#MPU+11)
        ld #user, reta
        st #user, *(#0x7e00)            ; frame: reta, cfct, st1 with UM set
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)
        isync
        reti

        .org 0x0100
user:   ld #1, t0
        trap
        add #1, t0
        trap
        add #1, t0
        b.l super                       ; supervisor only: slot 4
        .org 0x0180
user2:  ld #0xbad, t3
        b user2

        .org 0x00c0
super:  ld #0xbad, t3
        b super

        .org VECTORS + 8 * 11
        add #1, r5
        reti
        .org VECTORS + 8 * 4
        add #1, r7
        b h4
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt

        .org 0x4100
h4:     mov reta, a2
        bcc.nz r6, halt
        ld #1, r6
        b.l user2                       ; user only: slot 4 in supervisor mode
halt:   b halt
