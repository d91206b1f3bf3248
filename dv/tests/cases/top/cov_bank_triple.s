; A dual MAC whose coefficient, X and Y words share one bank, held in AC1 behind stores to that
; bank at distances 1 to 4, so that all three read ports lose the bank in one cycle
        .data 0x1800
x:      .word 0x0100, 0x0200, 0x0300, 0x0400
        .data 0x1810
y:      .word 0x0011, 0x0022, 0x0033, 0x0044
        .data 0x1820
h:      .word 0x4000, 0x2000, 0x1000, 0x0800
        .org 0
        lda r1, #x
        lda r2, #y
        lda r3, #0x1840
        lda r4, #0x1850
        ld #h, c
        ld #0x5555, t0
        st t0, *r3+
        mac2 a0, a1, *r1+, *r2+, *c+    ; distance 1
        st t0, *r3+
        nop
        mac2 a0, a1, *r1+, *r2+, *c+    ; distance 2
        st t0, *r3+ || st t0, *r4+
        nop
        nop
        mac2 a2, a3, *r1+, *r2+, *c+    ; distance 3, two stores in one packet
        stl a0, *r3+
        nop
        nop
        nop
        mpy2 a2, a3, *r1, *r2, *c       ; distance 4
halt:   b halt
