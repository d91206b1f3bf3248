; Entry frames are checked as supervisor writes: a trap whose frame lands on words without
; supervisor write goes to slot 14 without a push, with ssp, reta, cfct and st1 reloaded, and a
; trap from that handler then pushes its frame normally at the top of the DTCM
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x7d00, *(#MPU)             ; region 0: the frame area, supervisor read only
        st #0x7dff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0xc020, *(#MPU+3)
        ld #0x1234, reta
        trap                            ; frame at 0x7dfc: slot 14
        ld #0xbad, t3
halt:   b halt

        .org VECTORS + 8 * 14
        mov ssp, t0
        b second
        .org VECTORS + 8 * 11
        ld #11, trn1
        b halt
        .org 0x4100
second: mov reta, t1
        trap                            ; frame below the DTCM top: allowed
