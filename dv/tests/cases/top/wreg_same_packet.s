; One packet that writes one register through two routes, and the packet right behind it reading
; that register: a DU result beside a window store to an accumulator half, t, trn or st0, two
; window stores to one register, a move, load or address-stage write of a pointer, bk, bsa, st2,
; ssp, a flow register or st1 beside a window store to it, and loads into their own stepped
; pointer in 16- and 32-bit forms. The window store's value is kept.
        .equ VECTORS, 0x4000
        .data 0x1800
d:      .word 0x1811, 0x1822, 0x1833, 0x1844, 0x1855, 0x1866, 0x1877, 0x1888
        .word 0x1899, 0x18aa, 0x18bb, 0x18cc, 0x18dd, 0x18ee, 0x18ff, 0x9900
        .word 0x1808, 0x1809, 0x180a, 0x180b, 0x180c, 0x180d, 0x180e, 0x180f
        .data 0x1880
out:    .word 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
        .data 0x18c0
frame:  .word back, 0, 0, 0x4000
        .org 0
        ld #0x7e00, ssp
        ld #0x7f00, sp
        ld #VECTORS, vbr
        ldl #0x12345678, a0
        ldl #0x0fedcba9, a1
        ld #0x3a83, t1
        ld #0x4468, t2
        ld #1, t0
        lda r0, #d
        lda r1, #out

; DU RESULT AND WINDOW STORE, ACCUMULATOR
        lda r3, #0x8002                 ; a1 bits 15:0
        add a0, a1 || st t1, *r3
        mov a1, a2
        lda r3, #0x8003                 ; a1 bits 31:16
        sub a0, a1 || st t2, *r3
        stl a1, *r1+
        lda r3, #0x8004                 ; a2 bits 15:0
        mac t1, t2, a2 || st t1, *r3
        add a2, a0
        lda r3, #0x8006                 ; a3 bits 31:0
        ldl #0x00a5a5a5, a3
        mpy t1, t2, a3 || stl a0, *r3
        bcc.gt a3, acc_next
        ld #0x0bad, t3
acc_next:
        ld *(#0x8007), t3

; DU RESULT AND WINDOW STORE, T, TRN AND ST0
        lda r3, #0x800c                 ; t2
        exp a0, t2 || st t1, *r3
        st t2, *r1+
        lda r3, #0x800e                 ; t3
        norm a1, a2, t3 || st t0, *r3
        sfta a0, t3, a3
        lda r3, #0x8026                 ; trn0
        cmpsel a0, a1, t0 || st t2, *r3
        mov trn0, t3
        lda r3, #0x8028                 ; trn1
        cmpsel a1, a2, t0, trn1 || st t1, *r3
        ld *(#0x8028), t3
        lda r3, #0x802a                 ; st0
        ld #0x0010, t3
        add a0, a1 || st t3, *r3
        bcc c, st0_carry
        mov st0, t3
st0_carry:
        ld #0x0003, t3
        btst #3, a0, tc1 || st t3, *r3
        bcc ntc2, st0_bad
        st st0, *r1+
        ld #0, t3
        btst #0, a3, tc2 || st t3, *r3
        bcc tc2, st0_bad
        cmpsel a0, a1, t0 || st t3, *r3
        ld *(#0x802a), t3
        b st0_done
st0_bad:
        ld #0x0bad, t3
st0_done:

; TWO WINDOW STORES TO ONE REGISTER
        lda r3, #0x800c                 ; t2, both stores
        lda r4, #0x800c
        st t1, *r3 || st t0, *r4
        mov t2, t3
        lda r3, #0x8000                 ; a0 bits 15:0 and 31:16
        lda r4, #0x8001
        st t1, *r3 || st t2, *r4
        stl a0, *r1+
        stl a1, *r3 || st t0, *r4
        mov a0, a3
        st t2, *r4 || stl a2, *r3
        add a0, a3
        lda r3, #0x8010                 ; r0, both stores
        lda r4, #0x8010
        ld #d + 4, t3
        st t1, *r3 || st t3, *r4
        ld *r0+, t2
        lda r3, #0x8044                 ; bk2, both stores
        lda r4, #0x8044
        ld #4, t3
        st t1, *r3 || st t3, *r4
        mov bk2, trn1
        lda r3, #0x803a                 ; rea0 bits 15:0, then bits 23:16
        lda r4, #0x803b
        st t1, *r3 || st t0, *r4
        ld *(#0x803a), trn0
        mov rea0, a2

; LOAD INTO ITS OWN STEPPED POINTER
        ld #2, t0
        ld #1, t1
        lda r2, #d + 4
        ld *r2+, r2
        ld *r2, t3
        ld *r2-, r2
        st r2, *r1+
        ld *r2+t0, r2
        mov r2, trn0
        ld *r2-t0, r2
        ld *(#0x8014), trn1
        ld *r2+t1, r2
        ld *r2-, t3
        ld *r2-t1, r2
        mov.au r2, r5
        lda r2, #d
        ld #4, t0
        ld *r2+t0b, r2
        ld *r2+t0b, t3
        ld *+r2(#3), r2
        ld *r2, t2
        ld *r2+(#-2), r2
        st r2, *r1+
        ld #2, t0
        lda r4, #d + 8
        ldl *r4+, r4
        ld *r4, t3
        ldl *r4-, r4
        mov r4, trn0
        ldl *r4+t0, r4
        ld *(#0x8018), trn1
        ldl *r4-t0, r4
        ld *r4+, t2
        ldl *r4+t1, r4
        st r4, *r1+
        ldl *r4-t1, r4
        mov.au r4, r6
        lda r4, #d + 6
        ldl *+r4(#2), r4
        ld *r4, t3
        ldl *r4+(#-2), r4
        mov r4, trn0
        ld #d + 12, sp
        pop sp
        push t3
        ld #0x7f00, sp

; POINTER BY A MOVE, A LOAD OR IN AD, BESIDE A WINDOW STORE TO IT
        lda r3, #0x8014                 ; r2
        ld #d + 3, t1
        ld #d + 9, t2
        mov t1, r2 || st t2, *r3
        ld *r2+, t3
        mov.reg t2, r2 || st t1, *r3
        mov r2, trn0
        ld *r0, r2 || st t2, *r3
        ld *(#0x8014), trn1
        lda r2, #d + 1 || st t1, *r3
        ld *r2, t3
        ld *r2+, t0 || st t2, *r3
        st r2, *r1+
        add t0, r2 || st t1, *r3
        ld *r2-, t3
        lda r3, #0x8016                 ; r3 itself
        st t2, *r3+
        ld *r3, t3
        lda r3, #0x8016
        st t1, *r3-
        mov r3, trn0

; CIRCULAR REGISTERS BY A MOVE OR A LOAD BESIDE A WINDOW STORE
        ld #d, bsa2
        ld #8, bk2
        ld #4, t1
        ld #6, t2
        lda r3, #0x8044                 ; bk2
        lda r2, #d + 5
        mov t1, bk2 || st t2, *r3
        ld *r2+%, t3
        mov t2, bk2 || st t1, *r3
        ld *r2+%, t3
        ld *r2+%, trn0
        lda r3, #0x8064                 ; bsa2
        ld #d + 2, t1
        ld *(#frame + 1), bsa2
        ld *r0, bsa2 || st t1, *r3
        lda r2, #d + 5
        ld *r2+%, t3
        ld *r2+%, trn1
        lda r3, #0x802e                 ; st2
        ld #0x0004, t1
        ld #0x0100, t2
        mov t2, st2 || st t1, *r3
        lda r2, #d + 5
        ld *r2+, t3
        mov t1, st2 || st t2, *r3
        ld *r2+, trn0
        mov st2, trn1
        ld #0, st2
        lda r3, #0x8050                 ; bkc and bsac
        lda r4, #0x8070
        ld #3, t1
        ld #d, t2
        mov t2, bsac || st t2, *r4
        mov t1, bkc || st t1, *r3
        ld #d + 2, c
        mpy *r0, *c+%, a0
        mpy *r0, *c+%, a1

; SSP AND FLOW REGISTERS BESIDE A WINDOW STORE
        lda r3, #0x8024                 ; ssp
        ld #0x7e80, t1
        ld #0x7e40, t2
        mov t1, ssp || st t2, *r3
        trap
        mov ssp, t3
        ld #0x7e00, ssp
        lda r3, #0x8030                 ; reta bits 15:0
        ld #back, t1
        ld #frame, sp
        ld *r0, reta || st t1, *r3
        ret
        ld #0x0bad, t3
back:   mov sp, trn0
        ld #0x7f00, sp
        lda r3, #0x8032                 ; cfct
        ld #0x0503, t1
        mov t2, cfct || st t1, *r3
        ld *(#0x8032), t3
        lda r3, #0x8034                 ; brc0
        mov t2, brc0 || st t1, *r3
        mov brc0, trn1
        lda r3, #0x8036                 ; brc1
        ld *r0, brc1 || st t1, *r3
        st brc1, *r1+
        lda r3, #0x8038                 ; rsa0 bits 15:0
        ldl #0x00123456, a2
        lda r5, #out + 12
        stl a2, *r5
        ldl *r5, rsa0 || st t1, *r3
        mov rsa0, a3
        lda r3, #0x803f                 ; rea1 bits 23:16
        ld #0x0012, t1
        mov t2, rea1 || st t1, *r3
        ld *(#0x803f), t3
        lda r3, #0x803c                 ; rsa1
        mov.reg t2, rsa1 || stl a2, *r3
        mov rsa1, a1

; ST1 IN SUPERVISOR MODE BESIDE A WINDOW STORE
        lda r3, #0x802c                 ; st1
        ld #0x4010, t1
        ld #0x4001, t2
        mov t1, st1 || st t2, *r3
        mpy t1, t2, a0
        ld *r0, st1 || st t1, *r3
        ld *(#d + 15), a1
        ld #0x4000, st1

; ST1 IN USER MODE BESIDE A WINDOW STORE
        st #0, *(#0x8180)               ; region 0: code, user execute
        st #0x0fff, *(#0x8181)
        st #0, *(#0x8182)
        st #0x8009, *(#0x8183)
        st #0x8000, *(#0x8184)          ; region 1: the core registers, user read and write
        st #0x807f, *(#0x8185)
        st #0, *(#0x8186)
        st #0xc006, *(#0x8187)
        st #0x1800, *(#0x8188)          ; region 2: the data, user read and write
        st #0x18ff, *(#0x8189)
        st #0, *(#0x818a)
        st #0xc006, *(#0x818b)
        ld #user, reta
        st #user, *(#0x7e00)
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)
        isync
        reti
user:   ld #0x0011, t1
        ld #0x4014, t2
        mov t1, st1 || st t2, *r3
        mov st1, t3
        ld *(#d + 15), a0
        mov t2, st1 || st t1, *r3
        st st1, *r1+
        ld *(#d + 15), a1
        mpy t1, t2, a2
        trap
        ld *(#0x802c), t3
halt:   b halt

        .org VECTORS + 8 * 11
        mov ssp, trn1
        reti
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 10
        ld #10, trn1
        b halt
