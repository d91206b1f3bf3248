; A supervisor write of st1.UM ends the supervisor region, and the next instruction lies in a
; user-only region. Decode reads that instruction's first byte for the P bit of the st1 write,
; under the supervisor mode the write was fetched in, so the write faults with slot 4 and st1 stays
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: supervisor code up to the st1 write
        st #user-1, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8008, *(#MPU+3)
        st #user, *(#MPU+4)             ; region 1: user code, user only
        st #user+0xff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0x8001, *(#MPU+7)
        isync
        .align 4
        ld #0xc000, st1
user:   ld #0x600d, t0
halt:   b halt

        .org VECTORS + 8 * 4
        mov reta, a2
        b stop
        .org VECTORS + 8 * 2
        ld #2, trn1
        b stop
        .org VECTORS + 8 * 3
        ld #3, trn1
        b stop
        .org 0x4100
stop:   b stop
