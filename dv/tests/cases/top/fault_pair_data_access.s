; A pair whose second instruction faults (data address outside every region, slot 12) after the first
; has stepped a pointer: the pointer and every register are as before the packet
        .equ VECTORS, 0x4000
        .data 0x1a00
d:      .word 0x0101, 0x0202
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r1, #d
        lda r2, #0x9000                 ; between the register and external windows
        ld *r1+, t0 || ld *r2+, t1      ; second read faults
        ld #0xbad, t3
halt:   b halt

        .org VECTORS + 8 * 12
        ld #12, trn1
        b halt
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
