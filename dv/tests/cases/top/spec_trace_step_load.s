; A load or pop into the pointer that its own operand steps leaves the stepped pointer and
; loses the loaded value: every stepping Smem mode on ld, ldl *r4+ and *r4- into r4, pop sp, and
; a load through r2 of r2's own register-window word. Each record names the pointer once.
        .data 0x1500
d:      .word 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007, 0x1008
        .word 0x1009, 0x100a, 0x100b, 0x100c, 0x100d, 0x100e, 0x100f, 0x1010
        .org 0
        ld #3, t0
        ld #2, t1
        lda r2, #d + 4
        ld *r2+, r2
        mov r2, trn0
        ld *r2-, r2
        ld *r2+t0, r2
        ld *r2-t0, r2
        ld *r2+t1, r2
        ld *r2-t1, r2
        mov r2, trn1
        ld #4, t0
        lda r2, #d
        ld *r2+t0b, r2
        ld *r2+t0b, r2
        mov r2, trn0
        ld *+r2(#3), r2                 ; mode 9
        ld *r2+(#-2), r2                ; mode 10
        mov r2, trn1
        lda r4, #d + 8
        ldl *r4+, r4
        mov r4, trn0
        ldl *r4-, r4
        mov r4, trn1
        ld #d + 10, sp
        pop sp
        mov sp, t2
        pop sp
        mov sp, t3
        lda r2, #0x8014                 ; r2's own window word
        ld *r2+, r2
        mov r2, trn0
        ld *r2-, r2
        mov r2, trn1
        ld #0x7f00, sp
halt:   b halt
