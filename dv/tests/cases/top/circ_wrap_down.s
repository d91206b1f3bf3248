; Circular addressing enabled through st2 (no % suffix): wrap at the bottom, steps -1, -t0, -t1
        .data 0x1040
buf:    .word 0x20, 0x21, 0x22, 0x23, 0x24, 0x25
        .org 0
        ld #6, bk4
        ld #buf, bsa4
        ld #0x0010, st2                 ; r4 circular
        lda r4, #buf+1
        ld *r4-, t0                     ; buf+1, r4 = buf
        ld *r4-, t1                     ; buf, r4 wraps to buf+5
        ld *r4-, t2
        ld #4, t0
        ld #6, t1
        ld *r4-t0, t3                   ; buf+4, r4 = buf
        ld *r4-t1, a0                   ; step equal to bk, r4 stays buf
        ld *r4-t0, a1                   ; r4 = buf+2
        st t0, *r4-
        st t1, *r4-
        st t2, *r4-                     ; r4 wraps to buf+5
        lda r5, #buf
        ld *r5-, a2                     ; r5 is not circular: buf-1
        ld #0, st2
        ld *r4-, a3                     ; r4 linear again
        ld *r4-t0, a3
halt:   b halt
