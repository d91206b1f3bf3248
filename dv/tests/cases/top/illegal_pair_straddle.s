; An rptb with both block-repeat levels active is followed by an add with P set that straddles
; the end of the ITCM. The illegal rptb still pairs, so the packet takes the add, and its second
; byte lies in unmapped program space: the fetch fault (slot 13) outranks the illegal instruction
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l start
halt:   b halt

        .org 0x7ff5
start:  rptb 1, outer
        rptb 1, inner
        nop
        .byte 0x22, 0x01, 0x00          ; rptb 1 at 0x7ffc, third level
        .byte 0x88                      ; add a0, a1 with P set at 0x7fff, byte 1 outside
inner:
outer:  nop

        .include "fault_vectors.inc"
