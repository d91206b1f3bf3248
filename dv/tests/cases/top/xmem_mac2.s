; Dual-MAC reads from the window: Xmem from the window with Ymem and the coefficient in the
; DTCM, Xmem and Ymem both from the window, the coefficient through c from the window, every
; operand from the window, and Xmem and Ymem from the two FIFOs, each popped once a packet
        .equ XPAGE, 0x8300
        .data 0x0800
coef:   .word 0x1000, 0x2000, 0x4000, 0x0800
y:      .word 0x0300, 0x0500, 0x0700, 0x0900
        .org 0
        ld #0x4011, st1                 ; SXMD, FRCT
        lda r1, #0xc800
        ld #0x0123, t0
        ld #0x0101, t1
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        add t1, t0
        st t0, *r1+
        lda r1, #0xc800
        lda r2, #y
        ld #coef, c
        mpy2 a0, a1, *r1+, *r2+, *c+    ; Xmem from the window
        mac2 a0, a1, *r1+, *r2+, *c+
        lda r1, #0xc800
        lda r2, #0xc802
        mac2 a2, a3, *r1+, *r2+, *c+    ; Xmem and Ymem from the window
        mac2r a2, a3, *r1-, *r2-, *c-
        ld #0xc800, c
        lda r1, #y
        lda r2, #y+1
        mpy2 a0, a1, *r1+, *r2+, *c+    ; coefficient from the window
        mas2 a0, a1, *r1+, *r2+, *c+
        lda r1, #0xc801
        lda r2, #0xc802
        mac2 a2, a3, *r1, *r2, *c       ; every operand from the window
        mac *(#0xc803), t0, a0          ; single MAC with a window operand
        mac *r1+, *c+, a1               ; Xmem and Cmem from the window
        ld #0x100, t2
        st t2, *(#XPAGE)
        lda r1, #0xc008                 ; FIFO A
        lda r2, #0xc00c                 ; FIFO B
        ld #coef, c
        mpy2 a0, a1, *r1, *r2, *c
        mac2 a0, a1, *r1, *r2, *c+
        mac2 a2, a3, *r1, *r2, *c+
halt:   b halt
