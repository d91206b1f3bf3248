; A user program region in external code, bounded by 24-bit addresses through MPU_EXT: user code
; runs from the cache up to the region's last byte, and a jump to the first byte after it faults
; with slot 4
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .equ ICCTRL, 0x8310
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #2, t0
        st t0, *(#ICCTRL)               ; cache enable
        st #0x0000, *(#MPU)             ; region 0: 0x100000 to 0x10003f
        st #0x003f, *(#MPU+1)
        st #0x1010, *(#MPU+2)
        st #0x8001, *(#MPU+3)           ; user execute only
        st #entry, *(#MPU+4)            ; region 1: the ITCM packet that enters it
        st #entry+3, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0x8009, *(#MPU+7)           ; SX too: the st1 write reads its first byte for P
        isync
        .align 4
        ld #0xc000, st1
entry:  b.l ext

        .org 0x100000
ext:    ld #1, t0
        add #2, t0
        ld #0x0011, t1
        b.l ext_last
        .org 0x100030
ext_last:
        add #1, t1
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        b.l next                        ; ends on 0x10003f
        .org 0x100040
next:   ld #0xbad, t3

        .org VECTORS + 8 * 4
        mov reta, a2
        b halt
        .org VECTORS + 8 * 13
        ld #13, trn1
        b halt
halt:   b halt
