; DR-5: an older X or W write and a younger AD write of one pointer (WAW hold), the younger value wins
        .data 0x1d00
d:      .word 0x0d00, 0x0d01, 0x0d02, 0x0d03, 0x0d04, 0x0d05, 0x0d06, 0x0d07
        .data 0x1d20
frame:  .word 0x0000, 0x0000, d+7, d+6
        .data 0x1d80
buf:    .word 0x0e00, 0x0e01, 0x0e02, 0x0e03
        .org 0
        ld #frame, sp
        ld #0x0100, t0
        ld *sp(#2), r2
        lda r2, #buf
        mac *r2+, t0, a0                ; must read buf
        ld *sp(#3), r3
        aadd #1, r3                     ; AD op on the loaded value
        ld *r3, t1
        mov t0, r4                      ; X-stage write of r4
        amov #buf+2, r4                 ; younger AD write
        ld *r4-, t2
        ld *sp(#2), r5
        nop
        lda r5, #buf+3
        ld *r5, t3
        ld #d, c
        amov #buf, c
        mpy *r2, *c+, a1
        pop r6                          ; sp write and r6 write in W
        lda r6, #buf+1
        ld *r6, a2
        ld *sp(#0), a3                  ; sp after pop
halt:   b halt
