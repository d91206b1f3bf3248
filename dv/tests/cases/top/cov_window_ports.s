; Core registers through the window on the less used ports: a window read as the second read of
; a pair (port D) and through the coefficient pointer (port B), and window stores of every width
; as the second store of a pair (port F)
        .data 0x1800
d:      .word 0x1111, 0x2222, 0x3333, 0x4444
        .data 0x2800
h:      .word 0x0100
        .org 0
        lda r1, #d
        lda r3, #0x1840
        ld #0x0123, t0
        ld #0x0456, t1
        ldl #0x00789abc, a0
        ldl #0x0011ccdd, a1
        lda r2, #0x8008                 ; t0 low half
        ld *r1, t2 || ld *r2, t3        ; window read on port D
        ld #0x800a, c                   ; t1 low half
        mac *r1+, *c, a2                ; coefficient read through the window (port B)
        lda r2, #0x800c                 ; t2
        st t0, *r3+ || st t1, *r2       ; low half on port F
        lda r2, #0x8005                 ; a2 bits 31:16
        st t1, *r3+ || st t0, *r2       ; high half on port F
        lda r2, #0x8006                 ; a3 bits 31:0
        stl a0, *r3+ || stl a1, *r2     ; both halves on port F
        mov t2, r4
        mov a2, a1
        mov a3, a0
halt:   b halt
