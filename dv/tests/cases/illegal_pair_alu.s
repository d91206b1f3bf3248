; Illegal pair: two ALU instructions (one ALU). The packet faults with slot 2 and changes nothing.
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
        add a0, a1 !! sub a2, a3
        ld #0x7777, t0                  ; never reached
halt:   b halt

        .org VECTORS + 8
        ld #1, trn1
        b halt
        .org VECTORS + 16
        ld #2, trn1
        b halt
        .org VECTORS + 24
        ld #3, trn1
        b halt
        .org VECTORS + 32
        ld #4, trn1
        b halt
        .org VECTORS + 40
        ld #5, trn1
        b halt
        .org VECTORS + 48
        ld #6, trn1
        b halt
        .org VECTORS + 56
        ld #7, trn1
        b halt
        .org VECTORS + 64
        ld #8, trn1
        b halt
        .org VECTORS + 72
        ld #9, trn1
        b halt
        .org VECTORS + 80
        ld #10, trn1
        b halt
        .org VECTORS + 88
        ld #11, trn1
        b halt
        .org VECTORS + 96
        ld #12, trn1
        b halt
        .org VECTORS + 104
        ld #13, trn1
        b halt
        .org VECTORS + 112
        ld #14, trn1
        b halt
        .org VECTORS + 120
        ld #15, trn1
        b halt
