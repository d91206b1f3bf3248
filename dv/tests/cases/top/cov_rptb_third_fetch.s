; An rptb with both block-repeat levels active in the last word of the ITCM: its P byte lies in
; unmapped program space, so the fetch fault (slot 13) outranks the illegal third level (slot 2)
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l start
halt:   b halt

        .org 0x7ff6
start:  rptb 1, outer
        rptb 1, inner
        nop
        rptb 1, third                   ; bytes 0x7ffd to 0x7fff
third:  nop
inner:  nop
outer:  nop

        .include "fault_vectors.inc"
