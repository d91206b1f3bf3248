; Circular coefficient pointer through bkc, bsac and st2 bit 8 or the % suffix: *c+, *c-, *c+t0
        .data 0x2000
h:      .word 0x0100, 0x0200, 0x0300, 0x0400
        .data 0x1080
x:      .word 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x0006, 0x0007, 0x0008
        .word 0x0009, 0x000a, 0x000b, 0x000c, 0x000d, 0x000e, 0x000f, 0x0010
        .org 0
        ld #4, bkc
        ld #h, bsac
        ld #h+2, c
        lda r1, #x
        mpy *r1+, *c+%, a0              ; h+2
        mac *r1+, *c+%, a0              ; h+3, c wraps to h
        mac *r1+, *c+%, a0              ; h
        mac *r1+, *c-%, a0              ; h+1
        mac *r1+, *c-%, a0              ; h, c wraps to h+3
        ld #0x0100, st2                 ; c circular without %
        ld #3, t0
        mac *r1+, *c+t0, a1             ; h+3, c = h+2
        mac *r1+, *c+t0, a1             ; h+2, c = h+1
        mac *r1+, *c-, a1
        mac *r1+, *c-, a1               ; c wraps to h+3
        ld #h, c
        lda r2, #x
        lda r3, #x+1
        rpt 9
        mac2 a2, a3, *r2+, *r3+, *c+    ; c runs twice round the buffer
halt:   b halt
