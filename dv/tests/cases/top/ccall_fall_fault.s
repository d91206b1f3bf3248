; Conditional calls that fall through next to faults: the packet behind the call faults with
; slot 12 at an address taken from sp, or with slot 2, and the entry returns to it with sp
; unstepped; a call whose frame lies outside every data region faults with slot 12 when it is
; taken, and keeps sp
        .equ VECTORS, 0x4000
        .equ FAULTS, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x7d00, sp
        ld #0, t3
        lda r6, #resume1
        ccall.nz t3, sub                ; falls through
        ld *sp(#0x1300), t2             ; 0x9000: slot 12
resume1:
        lda r6, #resume2
        ccall.nz t3, sub                ; falls through
        .byte 0x58                      ; reserved opcode: slot 2
resume2:
        ld #0x9004, sp                  ; frame at 0x9000, outside every data region
        ld #1, t3
        lda r6, #resume3
        ccall.nz t3, sub                ; taken: slot 12, sp kept
        ld #0x0bad, t3
resume3:
        mov sp, t2
        ld #0x7d00, sp
        ld *(#FAULTS), a0
halt:   b halt

sub:    ld #0x0bad, t3
        ret

fault:  ld *(#FAULTS), t2
        add #1, t2
        st t2, *(#FAULTS)
        mov r6, reta
        reti

        .org VECTORS + 8 * 2
        b fault
        .org VECTORS + 8 * 12
        b fault
