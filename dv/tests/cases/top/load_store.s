; ld, ldh, st, ldl and stl of every register width, with SXMD clear and set
        .data 0x0400
src:    .word 0x8123, 0xfedc, 0x5678, 0x9abc, 0x0042, 0x00ff
        .org 0
        lda r1, #src
        lda r2, #0x0500
        ld *r1, a0                      ; zero-extended
        ldh *r1, a1
        ldl *r1, a2
        ld *r1, t0
        ld *r1, r3
        ld *r1, brc1
        ldl *r1(#2), reta               ; 24-bit register takes bits 23:0
        ldl *r1(#2), rsa1
        ldl *r1(#2), t1                 ; narrower destination takes the low bits
        ld #0x4010, st1                 ; SXMD set
        ld *r1, a3                      ; sign-extended
        ldh *r1, a0
        ldl *r1+, a1                    ; r1 steps by 2
        ld *r1-, trn0
        ld *r1+t0, trn1
        st a1, *r2+
        st t0, *r2+
        st reta, *r2+
        stl a2, *r2+
        stl reta, *r2+
        stl t0, *r2+                    ; zero-extended to 32 bits
        st r3, *r2+
        st st1, *r2+
        st #0x5a5a, *r2+
        ldl *(#src+3), a2               ; odd address reads the pair at src+2
        stl a2, *(#0x0511)              ; odd address writes the pair at 0x0510
        ld *(#0x0510), t2
        ld *(#0x0511), t3
halt:   b halt
