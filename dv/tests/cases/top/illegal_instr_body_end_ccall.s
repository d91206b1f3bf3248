; Illegal instruction: a ccall that would not be taken as the last packet of a block-repeat body.
; The packet faults with slot 2 and changes nothing.
        .equ VECTORS, 0x4000
        .data 0x1a00
d:      .word 0x0101, 0x0202, 0x0303, 0x0404, 0x0505, 0x0606
        .data 0x2a00
h:      .word 0x0011, 0x0022
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #d
        lda r2, #d+2
        ld #h, c
        ld #0x1234, t0
        ldl #0x00010000, a0
        ldl #0x00020000, a2
        ld *r1+, t1                     ; r1 = d+1 before the faulting packet
        rptb 3, last
        nop
last:   ccall.z t0, halt                ; t0 is not zero
        ld #0x7777, t0                  ; never reached
halt:   b halt

        .include "fault_vectors.inc"
