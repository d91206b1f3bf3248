; Illegal instruction: bcc on the flags with test 7, which is not defined. The packet faults
; with slot 2 and changes nothing.
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x1234, t0
        btst #0, *(#0x1a00), tc1
        .byte 0x34, 0x87, 0x08, 0x00
        ld #0x7777, t0                  ; never reached
halt:   b halt

        .include "fault_vectors.inc"
