; Circular addressing with the % suffix: wrap at the top of the buffer, steps +1, +t0, +(#k)
        .data 0x1000
buf:    .word 0x10, 0x11, 0x12, 0x13, 0x14
        .org 0
        ld #5, bk2
        ld #buf, bsa2
        lda r2, #buf+3
        ld *r2+%, t0                    ; buf+3, r2 = buf+4
        ld *r2+%, t1                    ; buf+4, r2 wraps to buf
        ld *r2+%, t2                    ; buf, r2 = buf+1
        ld #3, t0
        ld *r2+t0%, t3                  ; buf+1, r2 = buf+4
        ld *r2+t0%, a0                  ; buf+4, r2 = buf+2
        ld #5, t1
        ld *r2+t1%, a1                  ; step equal to bk: r2 stays buf+2
        ld *r2+(#4)%, a2                ; r2 = buf+1
        st t0, *r2+%
        st t1, *r2+%
        st t2, *r2+%
        st t3, *r2+%                    ; r2 wraps to buf
        mov bk2, bk3
        mov bsa2, bsa3
        lda r3, #buf+4
        mov *r3+%, *r2+%
        mov *r3+%, *r2+%
halt:   b halt
