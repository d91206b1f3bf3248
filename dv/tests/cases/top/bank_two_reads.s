; Bank conflicts between reads of one packet: two operands and the coefficient in one bank
        .data 0x3000
a:      .word 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x0006, 0x0007, 0x0008
        .word 0x0009, 0x000a, 0x000b, 0x000c, 0x000d, 0x000e, 0x000f, 0x0010
        .org 0
        lda r2, #a                      ; even bank of block 3
        lda r3, #a+2                    ; same even bank
        ld #a+4, c                      ; same even bank again
        mac2 a0, a1, *r2+, *r3+, *c+    ; three reads of one bank
        lda r2, #a
        lda r3, #a+1                    ; odd bank: no conflict
        mac2 a0, a1, *r2+, *r3+, *c+
        mac2 a0, a1, *r2+, *r3+, *c+    ; both odd against an even c
        lda r4, #a+6
        lda r5, #a+8
        ld *r4, t0 || ld *r5, t1        ; two loads on one bank
        ld *r4+, t2 || add *r5+, a2
        mov *r4+, *r5+                  ; read and write of one bank in different stages
        rpt 3
        mac2 a2, a3, *r2+, *r3+, *c+    ; r2 and r3 alternate banks, c conflicts every other run
        lda r6, #a+3
        ld #a+5, c
        mac *r6, *c, a0 || ld *r6+, t3  ; one odd bank three times
halt:   b halt
