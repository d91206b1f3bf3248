; mov between registers of every width, memory-to-memory mov, st #k16 short and long, ldl #k32
        .data 0x0700
m:      .word 0x1111, 0x2222, 0x3333, 0x4444
        .org 0
        ldl #0x123456, a0
        ldl #0xfedcba98, a1
        mov.reg a0, a2                  ; register move opcode 0x1C
        mov a1, reta
        mov reta, t0
        mov t0, a3                      ; zero-extended, SXMD clear
        ld #0x4010, st1
        mov.reg t0, a3                  ; sign-extended
        mov a1, r5
        mov r5, bk5
        mov bk5, bsa5
        mov st2, t1
        mov rptc, t2                    ; rptc reads as 0
        mov brc0, t3
        mov a1, rea1
        mov rea1, a2
        mov trn0, trn1
        lda r1, #m
        lda r2, #0x0710
        mov *r1+, *r2+
        mov *r1+, *r2-
        mov *r1, *r2
        st #0xabcd, *r2+
        st #-1, *r2(#5)
        st #7, *(#0x0720)
        ldl #0x89abcdef, a0
        ldl #-2, t3
        ldl #0x00400000, reta
halt:   b halt
