; An instruction illegal for a non-zero 0 field (mac t, t) fills the last three bytes of the
; ITCM. Its opcode is pairable, so decode reads the byte after it for its P bit, and that byte
; lies in unmapped program space: the fetch fault (slot 13) outranks the illegal instruction
        .equ VECTORS, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        b.l tail
halt:   b halt

        .org 0x7ffd
tail:   .byte 0x18, 0x48, 0x41          ; bytes 0x7ffd to 0x7fff

        .include "fault_vectors.inc"
