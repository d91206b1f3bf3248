; 32-bit operands: steps of 2 in modes 1 and 2, address bit 0 ignored, high half at the odd address
        .data 0x1500
d:      .word 0x0000, 0x1111, 0x2222, 0x3333, 0x4444, 0x5555, 0x6666, 0x7777
        .org 0
        lda r1, #d
        lda r2, #d+5                    ; odd pointer
        ld #3, t0
        ldl *r1+, a0
        ldl *r1+, a1
        ldl *r1-, a2
        ldl *r2-, a3                    ; reads d+4, r2 = d+3
        ldl *r2+t0, a0                  ; reads d+2
        ldl *r2, a1                     ; r2 = d+6
        lda r3, #0x1520
        stl a0, *r3+
        stl a1, *r3+
        stl a3, *r3-
        lda r4, #0x1531
        stl a2, *r4+                    ; writes 0x1530, r4 = 0x1533
        stl a2, *r4                     ; writes 0x1532
        add2 *r1+, a0
        subadd *r2-, a1
halt:   b halt
