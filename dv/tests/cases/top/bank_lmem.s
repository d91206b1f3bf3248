; 32-bit operands against other reads: an Lmem takes the even and the odd bank of its block
        .data 0x3300
a:      .word 0x2000, 0x2001, 0x2002, 0x2003, 0x2004, 0x2005, 0x2006, 0x2007
        .data 0x4300
b:      .word 0x3000, 0x3001, 0x3002, 0x3003
        .org 0
        lda r1, #a
        lda r2, #a+5
        lda r3, #b
        ldl *r1+, a0 || ld *r2, t0      ; odd bank twice
        ldl *r1+, a1 || ld *r3, t1      ; other block: no conflict
        ldl *r1, a2 || ldl *r2, a3      ; both banks twice
        add2 *r1, a0 || ld *r2-, t2
        ldl *r3+, a1 || ldl *r2, a2
        stl a0, *r1 || ld *r2, t3
        ld *r1(#1), t3                  ; high word of the 32-bit store
        ldl *r1, a3
        stl a1, *r3 || stl a2, *r1      ; two 32-bit stores in two blocks
        ldl *r3, a0
halt:   b halt
