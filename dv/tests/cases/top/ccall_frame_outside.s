; A conditional call that falls through while sp places its frame outside every data region:
; it stores no frame, so it must not fault, and the packet behind it runs
        .equ VECTORS, 0x4000
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x9004, sp                  ; frame at 0x9000
        ld #0, t3
        ccall.nz t3, sub                ; falls through: no frame, no fault
        ld #0x0011, t1
        ld #0x7d00, sp
halt:   b halt

sub:    ld #0x0bad, t3
        ret

        .include "fault_vectors.inc"
