; The reserved opcode 0x58 in the last byte of the ITCM: a reserved opcode is not pairable and
; ends its packet, so the unmapped byte after it is not read and the packet faults with slot 2
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l tail
halt:   b halt

        .org 0x7ffc
tail:   nop
        nop
        nop
        .byte 0x58                      ; byte 0x7fff

        .include "fault_vectors.inc"
