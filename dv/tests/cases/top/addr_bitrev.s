; Bit-reversed addressing (mode 7) over a 16-point and an 8-point buffer, copied into natural order
        .data 0x1100
n16:    .word 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
        .data 0x1120
n8:     .word 100, 101, 102, 103, 104, 105, 106, 107
        .org 0
        lda r1, #n16
        lda r2, #0x1140
        ld #8, t0
        rptb 15, end16
        ld *r1+t0b, t1
end16:  st t1, *r2+
        lda r1, #n8
        lda r2, #0x1160
        ld #4, t0
        rptb 7, end8
        ld *r1+t0b%, t2                 ; % is ignored in mode 7
end8:   st t2, *r2+
        lda r3, #n16+3
        ld #8, t0
        ld *r3+t0b, a0                  ; starts inside the buffer
        ld *r3+t0b, a1
        ld *r3+t0b, a2
halt:   b halt
