; Code that runs to the end of the ITCM (32 KB): the last instruction is pairable, so its P byte
; is fetched from unmapped program space and the packet faults with slot 13
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l tail
halt:   b halt

        .org 0x7ff8
tail:   add #1, a0
        ld #1, t0                       ; last word of the ITCM
        ld #0xbad, t3

        .org VECTORS + 8 * 13
        ld #13, trn1
        b halt
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
