; An address register and the circular-buffer registers written in W and read by the packets
; one, two and three behind it: r2 by a load, a move, an AU result, a load into its own stepped
; pointer in every stepping mode and 32-bit forms, and window stores, also beside a move, a step
; or an address-stage write of r2; bk2, bsa2, st2, bkc and bsac by moves, loads and window
; stores. The readers address through the register, step it circularly, move, store it, test it
; or read it through the register window.
        .data 0x1a00
d:      .word 0x1a03, 0x1a04, 0x1a05, 0x1a06, 0x1a07, 0x1a08, 0x1a09, 0x1a0a
        .word 0x1a0b, 0x0004, 0x1a0d, 0x1a0e, 0x1a0f, 0x1a10, 0x1a11, 0x1a12
        .data 0x1c00
out:    .word 0
        .org 0
        ld #2, t0
        ld #1, t1
        lda r0, #d + 2
        lda r1, #out

; ADDRESS REGISTER
        ld #d + 6, t2
        ld #d + 9, t3
        ; load
        lda r2, #d + 4
        ld *r0, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r0, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r0, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r0, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r0, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r0, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r0, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r0, r2
        bcc.nz r2, n1
n1:
        lda r2, #d + 4
        ld *r0, r2
        nop
        bcc.nz r2, n2
n2:
        lda r2, #d + 4
        ld *r0, r2
        nop
        nop
        bcc.nz r2, n3
n3:
        ; move
        lda r2, #d + 4
        mov t2, r2
        ld *r2, trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        mov t2, r2
        ld *r2+, trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        mov t2, r2
        mov r2, a2
        lda r2, #d + 4
        mov t2, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        mov t2, r2
        st r2, *r1+
        lda r2, #d + 4
        mov t2, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        mov t2, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        mov t2, r2
        bcc.nz r2, n4
n4:
        lda r2, #d + 4
        mov t2, r2
        nop
        bcc.nz r2, n5
n5:
        lda r2, #d + 4
        mov t2, r2
        nop
        nop
        bcc.nz r2, n6
n6:
        ; AU result in X
        lda r2, #d + 4
        add t0, r2
        ld *r2, trn1
        lda r2, #d + 4
        add t0, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        add t0, r2
        ld *r2+, trn1
        lda r2, #d + 4
        add t0, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        add t0, r2
        mov r2, a2
        lda r2, #d + 4
        add t0, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        add t0, r2
        st r2, *r1+
        lda r2, #d + 4
        add t0, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        add t0, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        add t0, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        add t0, r2
        bcc.nz r2, n7
n7:
        lda r2, #d + 4
        add t0, r2
        nop
        bcc.nz r2, n8
n8:
        lda r2, #d + 4
        add t0, r2
        nop
        nop
        bcc.nz r2, n9
n9:
        ; load into its own stepped pointer, mode 1
        lda r2, #d + 4
        ld *r2+, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2+, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+, r2
        bcc.nz r2, n10
n10:
        lda r2, #d + 4
        ld *r2+, r2
        nop
        bcc.nz r2, n11
n11:
        lda r2, #d + 4
        ld *r2+, r2
        nop
        nop
        bcc.nz r2, n12
n12:
        ; mode 2
        lda r2, #d + 4
        ld *r2-, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2-, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2-, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-, r2
        bcc.nz r2, n13
n13:
        lda r2, #d + 4
        ld *r2-, r2
        nop
        bcc.nz r2, n14
n14:
        lda r2, #d + 4
        ld *r2-, r2
        nop
        nop
        bcc.nz r2, n15
n15:
        ; mode 3
        lda r2, #d + 4
        ld *r2+t0, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0, r2
        bcc.nz r2, n16
n16:
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        bcc.nz r2, n17
n17:
        lda r2, #d + 4
        ld *r2+t0, r2
        nop
        nop
        bcc.nz r2, n18
n18:
        ; mode 6
        lda r2, #d + 4
        ld *r2-t1, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2-t1, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2-t1, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2-t1, r2
        bcc.nz r2, n19
n19:
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        bcc.nz r2, n20
n20:
        lda r2, #d + 4
        ld *r2-t1, r2
        nop
        nop
        bcc.nz r2, n21
n21:
        ; mode 7
        lda r2, #d + 4
        ld *r2+t0b, r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+t0b, r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+t0b, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+t0b, r2
        bcc.nz r2, n22
n22:
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        bcc.nz r2, n23
n23:
        lda r2, #d + 4
        ld *r2+t0b, r2
        nop
        nop
        bcc.nz r2, n24
n24:
        ; mode 9
        lda r2, #d + 4
        ld *+r2(#3), r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        mov r2, a2
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *+r2(#3), r2
        st r2, *r1+
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *+r2(#3), r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *+r2(#3), r2
        bcc.nz r2, n25
n25:
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        bcc.nz r2, n26
n26:
        lda r2, #d + 4
        ld *+r2(#3), r2
        nop
        nop
        bcc.nz r2, n27
n27:
        ; mode 10
        lda r2, #d + 4
        ld *r2+(#-3), r2
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        mov r2, a2
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ld *r2+(#-3), r2
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ld *r2+(#-3), r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ld *r2+(#-3), r2
        bcc.nz r2, n28
n28:
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        bcc.nz r2, n29
n29:
        lda r2, #d + 4
        ld *r2+(#-3), r2
        nop
        nop
        bcc.nz r2, n30
n30:
        ; 32-bit, mode 1
        lda r2, #d + 4
        ldl *r2+, r2
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+, r2
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+, r2
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+, r2
        bcc.nz r2, n31
n31:
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        bcc.nz r2, n32
n32:
        lda r2, #d + 4
        ldl *r2+, r2
        nop
        nop
        bcc.nz r2, n33
n33:
        ; 32-bit, mode 4
        lda r2, #d + 4
        ldl *r2-t0, r2
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        mov r2, a2
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2-t0, r2
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2-t0, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2-t0, r2
        bcc.nz r2, n34
n34:
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        bcc.nz r2, n35
n35:
        lda r2, #d + 4
        ldl *r2-t0, r2
        nop
        nop
        bcc.nz r2, n36
n36:
        ; 32-bit, mode 5
        lda r2, #d + 4
        ldl *r2+t1, r2
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        ldl *r2+t1, r2
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        ldl *r2+t1, r2
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        ldl *r2+t1, r2
        bcc.nz r2, n37
n37:
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        bcc.nz r2, n38
n38:
        lda r2, #d + 4
        ldl *r2+t1, r2
        nop
        nop
        bcc.nz r2, n39
n39:
        ; window store
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        bcc.nz r2, n40
n40:
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        bcc.nz r2, n41
n41:
        lda r2, #d + 4
        lda r3, #0x8014
        st t2, *r3
        nop
        nop
        bcc.nz r2, n42
n42:
        ; move beside a window store
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        bcc.nz r2, n43
n43:
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        bcc.nz r2, n44
n44:
        lda r2, #d + 4
        lda r3, #0x8014
        mov t3, r2 || st t2, *r3
        nop
        nop
        bcc.nz r2, n45
n45:
        ; step beside a window store
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        bcc.nz r2, n46
n46:
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        bcc.nz r2, n47
n47:
        lda r2, #d + 4
        lda r3, #0x8014
        ld *r2+, trn0 || st t2, *r3
        nop
        nop
        bcc.nz r2, n48
n48:
        ; address-stage write beside a window store
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        ld *r2, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        mov r2, a2
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        st r2, *r1+
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        bcc.nz r2, n49
n49:
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        bcc.nz r2, n50
n50:
        lda r2, #d + 4
        lda r3, #0x8014
        lda r2, #d + 2 || st t2, *r3
        nop
        nop
        bcc.nz r2, n51
n51:
        ; window store onto its own stepped pointer
        lda r2, #0x8014
        st t2, *r2+
        ld *r2, trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        ld *r2, trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        ld *r2, trn1
        lda r2, #0x8014
        st t2, *r2+
        ld *r2+, trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        ld *r2+, trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        ld *r2+, trn1
        lda r2, #0x8014
        st t2, *r2+
        mov r2, a2
        lda r2, #0x8014
        st t2, *r2+
        nop
        mov r2, a2
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        mov r2, a2
        lda r2, #0x8014
        st t2, *r2+
        st r2, *r1+
        lda r2, #0x8014
        st t2, *r2+
        nop
        st r2, *r1+
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        st r2, *r1+
        lda r2, #0x8014
        st t2, *r2+
        ld *(#0x8014), trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        ld *(#0x8014), trn1
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        ld *(#0x8014), trn1
        lda r2, #0x8014
        st t2, *r2+
        bcc.nz r2, n52
n52:
        lda r2, #0x8014
        st t2, *r2+
        nop
        bcc.nz r2, n53
n53:
        lda r2, #0x8014
        st t2, *r2+
        nop
        nop
        bcc.nz r2, n54
n54:

; BK
        ld #3, t0
        ld #5, t1
        ; bk2 by a move
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        mov t0, bk2
        nop
        nop
        ld *(#0x8044), trn1
        ; bk2 by a load
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        ld *(#d + 9), bk2
        nop
        nop
        ld *(#0x8044), trn1
        ; bk2 by a window store
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        st t0, *r3
        nop
        nop
        ld *(#0x8044), trn1
        ; bk2 by a move beside a window store
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        nop
        ld *r2-%, trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        nop
        mov bk2, a2
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        nop
        st bk2, *r1+
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        ld *(#0x8044), trn1
        lda r2, #d + 5
        ld #d, bsa2
        ld #8, bk2
        lda r3, #0x8044
        mov t1, bk2 || st t0, *r3
        nop
        nop
        ld *(#0x8044), trn1

; BSA
        ld #d + 2, t2
        ; bsa2 by a move
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        mov t2, bsa2
        nop
        nop
        ld *(#0x8064), trn1
        ; bsa2 by a window store
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        st t2, *r3
        nop
        nop
        ld *(#0x8064), trn1
        ; bsa2 by a load beside a window store
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        nop
        ld *r2+%, trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        nop
        mov bsa2, a2
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        nop
        st bsa2, *r1+
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        ld *(#0x8064), trn1
        lda r2, #d + 5
        ld #6, bk2
        ld #d, bsa2
        lda r3, #0x8064
        ld *r0, bsa2 || st t2, *r3
        nop
        nop
        ld *(#0x8064), trn1

; ST2
        ld #4, t0
        ld #0x0100, t3
        ; st2 by a move
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        mov t0, st2
        nop
        nop
        ld *(#0x802e), trn1
        ; st2 by a window store
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        st t0, *r3
        nop
        nop
        ld *(#0x802e), trn1
        ; st2 by a move beside a window store
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        nop
        ld *r2+, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        nop
        ld *r2-, trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        nop
        mov st2, a2
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        nop
        st st2, *r1+
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        ld *(#0x802e), trn1
        lda r2, #d + 5
        ld #4, bk2
        ld #d + 2, bsa2
        ld #0, st2
        lda r3, #0x802e
        mov t3, st2 || st t0, *r3
        nop
        nop
        ld *(#0x802e), trn1

; COEFFICIENT BUFFER
        ld #0, st2
        ld #3, t0
        ld #d + 1, t2
        ld #d + 2, t1
        ; bkc by a move
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        mov t0, bkc
        nop
        nop
        ld *(#0x8070), trn1
        ; bkc by a window store
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8050
        st t0, *r3
        nop
        nop
        ld *(#0x8070), trn1
        ; bsac by a move beside a window store
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        nop
        mpy *r0, *c+%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        nop
        mpy *r0, *c-%, a0
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        nop
        mov bkc, a2
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        nop
        ld *(#0x8050), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        ld *(#0x8070), trn1
        ld #d + 3, c
        ld #d, bsac
        ld #8, bkc
        lda r3, #0x8070
        mov t2, bsac || st t1, *r3
        nop
        nop
        ld *(#0x8070), trn1

halt:   b halt
