; Core registers through the memory-mapped window at 0x8000 + 2 x index: ordered with the packets around
        ld #0x1111, t0
        ld *(#0x8008), t1               ; t0 low half
        st #0x2222, *(#0x8008)          ; write t0 through the window
        add #1, t0
        ldl #0x23456789, a0
        ld *(#0x8001), t2               ; a0 bits 39:16
        st #0x8000, *(#0x8003)          ; a1 high half, sign-extended into 39:32
        st #0x5678, *(#0x8002)
        mov a1, a2
        st #0x4001, *(#0x802c)          ; st1 low half: FRCT
        mpy t0, t0, a3
        ld *(#0x8014), r3               ; r2 (index 0x0a)
        lda r2, #0x0042
        ld *(#0x8014), r4               ; after an AD write
        st #0x3000, *(#0x8014)
        ld *r2+, r5                     ; pointer written through the window
        ld *(#0x8054), t3               ; rptc reads 0
        ld *(#0x802a), r6               ; st0
halt:   b halt
