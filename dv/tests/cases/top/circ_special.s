; Circular corner rules: bk of 0 disables the wrap, modes 0, 7, 8 ignore it, modes 9 and 10 wrap
        .data 0x10c0
buf:    .word 0x30, 0x31, 0x32, 0x33, 0x34, 0x35, 0x36, 0x37
        .word 0x38, 0x39, 0x3a, 0x3b, 0x3c, 0x3d, 0x3e, 0x3f
        .org 0
        ld #buf, bsa1
        ld #0, bk1
        lda r1, #buf+15
        ld *r1+%, t0                    ; bk 0: linear, r1 = buf+16
        lda r1, #buf+3
        ld #4, bk1
        ld *r1%, t1                     ; mode 0 with %: r1 unchanged
        ld *r1(#2)%, t2                 ; mode 8 ignores circular
        ld #8, t0
        ld *r1+t0b%, t3                 ; mode 7 ignores circular
        lda r1, #buf+3
        ld *r1+(#2)%, a0                ; mode 10: reads buf+3, r1 wraps to buf+1
        ld *+r1(#3)%, a1                ; mode 9: r1 = buf+4 wraps to buf
        ld #0x0002, st2
        lda r1, #buf+2
        ld *r1+(#-3), a2                ; mode 10 through st2: r1 wraps to buf+3
        ld *r1+t0, a3                   ; step of 8 above bk 4: once-wrapped sum buf+7
halt:   b halt
