; ssp, vbr, st1 and the flow registers written in W and read by the packets one, two and three
; behind it: ssp by a move and a window store, read by a trap's frame; vbr by a window store,
; read by a trap's vector; reta by a window store, also beside a load, read by ret; brc0 by a
; window store or a move in a block-repeat body, read by the loop-back of its last packet; cfct,
; brc1, rsa0 and rea1 by window stores; st1 by a move, a load and a window store in supervisor
; and user mode, read by a product in fractional mode and a load under SXMD.
        .equ VECTORS, 0x4000
        .equ VECTORS2, 0x4400
        .data 0x1a00
d:      .word 0x1a03, 0x0000, 0x4011, 0x9a06, 0x0500, 0x1a08, 0x1a09, 0x1a0a
        .data 0x1b00
frame:  .word 0, 0, 0, 0x4000
        .data 0x1c00
out:    .word 0
        .org 0
        ld #0x7e00, ssp
        ld #0x7f00, sp
        ld #VECTORS, vbr
        lda r0, #d + 3
        lda r1, #out
        ld #0x7e80, t1
        ld #0x7e40, t2
; SSP
        ld #0x7e00, ssp
        mov t1, ssp
        trap
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        trap
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        nop
        trap
        ld #0x7e00, ssp
        mov t1, ssp
        mov ssp, a2
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        mov ssp, a2
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        nop
        mov ssp, a2
        ld #0x7e00, ssp
        mov t1, ssp
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        mov t1, ssp
        nop
        nop
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        nop
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        mov ssp, a2
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        mov ssp, a2
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        nop
        mov ssp, a2
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        lda r3, #0x8024
        st t2, *r3
        nop
        nop
        ld *(#0x8024), trn1
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        nop
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        nop
        nop
        trap
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        mov ssp, a2
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        nop
        mov ssp, a2
        ld #0x7e00, ssp
        lda r3, #0x8024
        mov t1, ssp || st t2, *r3
        nop
        nop
        mov ssp, a2
        ld #0x7e00, ssp
; VBR
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        trap
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        trap
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        nop
        trap
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        mov vbr, a2
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        mov vbr, a2
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        nop
        mov vbr, a2
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        ld *(#0x8052), trn1
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        ld *(#0x8052), trn1
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        lda r3, #0x8052
        st t3, *r3
        nop
        nop
        ld *(#0x8052), trn1
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        mov t3, vbr
        trap
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        mov t3, vbr
        nop
        trap
        ld #VECTORS, vbr
        ld #VECTORS2, t3
        mov t3, vbr
        nop
        nop
        trap
        ld #VECTORS, vbr
; RETA
        ld #frame, sp
        lda r3, #0x8030
        ld #n1, t3
        st t3, *r3
        ret
        ld #0x0bad, trn0
n1:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n2, t3
        st t3, *r3
        nop
        ret
        ld #0x0bad, trn0
n2:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n3, t3
        st t3, *r3
        nop
        nop
        ret
        ld #0x0bad, trn0
n3:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n4, t3
        ld *r0, reta || st t3, *r3
        ret
        ld #0x0bad, trn0
n4:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n5, t3
        ld *r0, reta || st t3, *r3
        nop
        ret
        ld #0x0bad, trn0
n5:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n6, t3
        ld *r0, reta || st t3, *r3
        nop
        nop
        ret
        ld #0x0bad, trn0
n6:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n7, t3
        ldl *r0, reta || st t3, *r3
        ret
        ld #0x0bad, trn0
n7:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n8, t3
        ldl *r0, reta || st t3, *r3
        nop
        ret
        ld #0x0bad, trn0
n8:
        mov sp, trn1
        ld #frame, sp
        lda r3, #0x8030
        ld #n9, t3
        ldl *r0, reta || st t3, *r3
        nop
        nop
        ret
        ld #0x0bad, trn0
n9:
        mov sp, trn1
        ld #0x7f00, sp
; BRC0 IN A BLOCK-REPEAT BODY
        ld #0, t0
        lda r3, #0x8034
        rptb 5, n10
        st t0, *r3
n10: add #1, r5
        mov brc0, trn0
        rptb 5, n11
        st t0, *r3
        nop
n11: add #1, r5
        mov brc0, trn0
        rptb 5, n12
        st t0, *r3
        nop
        nop
n12: add #1, r5
        mov brc0, trn0
        rptb 5, n13
        mov t0, brc0
n13: add #1, r5
        mov brc0, trn0
        rptb 5, n14
        mov t0, brc0
        nop
n14: add #1, r5
        mov brc0, trn0
        rptb 5, n15
        mov t0, brc0
        nop
        nop
n15: add #1, r5
        mov brc0, trn0
        rptb 5, n16
        ld *(#d + 1), brc0
n16: add #1, r5
        mov brc0, trn0
        rptb 5, n17
        ld *(#d + 1), brc0
        nop
n17: add #1, r5
        mov brc0, trn0
        rptb 5, n18
        ld *(#d + 1), brc0
        nop
        nop
n18: add #1, r5
        mov brc0, trn0
        rptb 5, n19
        add t1, r4 || st t0, *r3
n19: add #1, r5
        mov brc0, trn0
        rptb 5, n20
        add t1, r4 || st t0, *r3
        nop
n20: add #1, r5
        mov brc0, trn0
        rptb 5, n21
        add t1, r4 || st t0, *r3
        nop
        nop
n21: add #1, r5
        mov brc0, trn0
; OTHER FLOW REGISTERS
        lda r3, #0x8032
        ld #0x0500, t0
        ld #frame, sp
        ld #n22, t3
        mov t3, reta
        st t0, *r3
        ret
        ld #0x0bad, trn0
n22:
        ld #frame, sp
        ld #n23, t3
        mov t3, reta
        st t0, *r3
        nop
        ret
        ld #0x0bad, trn0
n23:
        ld #frame, sp
        ld #n24, t3
        mov t3, reta
        st t0, *r3
        nop
        nop
        ret
        ld #0x0bad, trn0
n24:
        st t0, *r3
        mov cfct, a2
        st t0, *r3
        nop
        mov cfct, a2
        st t0, *r3
        nop
        nop
        mov cfct, a2
        st t0, *r3
        ld *(#0x8032), trn1
        st t0, *r3
        nop
        ld *(#0x8032), trn1
        st t0, *r3
        nop
        nop
        ld *(#0x8032), trn1
        lda r3, #0x8036
        st t1, *r3
        mov brc1, a2
        lda r3, #0x8036
        st t1, *r3
        nop
        mov brc1, a2
        lda r3, #0x8036
        st t1, *r3
        nop
        nop
        mov brc1, a2
        lda r3, #0x8036
        st t1, *r3
        st brc1, *r1+
        lda r3, #0x8036
        st t1, *r3
        nop
        st brc1, *r1+
        lda r3, #0x8036
        st t1, *r3
        nop
        nop
        st brc1, *r1+
        lda r3, #0x8036
        st t1, *r3
        ld *(#0x8036), trn1
        lda r3, #0x8036
        st t1, *r3
        nop
        ld *(#0x8036), trn1
        lda r3, #0x8036
        st t1, *r3
        nop
        nop
        ld *(#0x8036), trn1
        lda r3, #0x8039
        st t1, *r3
        mov rsa0, a2
        lda r3, #0x8039
        st t1, *r3
        nop
        mov rsa0, a2
        lda r3, #0x8039
        st t1, *r3
        nop
        nop
        mov rsa0, a2
        lda r3, #0x8039
        st t1, *r3
        ld *(#0x8039), trn1
        lda r3, #0x8039
        st t1, *r3
        nop
        ld *(#0x8039), trn1
        lda r3, #0x8039
        st t1, *r3
        nop
        nop
        ld *(#0x8039), trn1
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        mov rea1, a2
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        nop
        mov rea1, a2
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        nop
        nop
        mov rea1, a2
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        ld *(#0x803e), trn1
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        nop
        ld *(#0x803e), trn1
        lda r3, #0x803e
        mov t2, rea1 || st t1, *r3
        nop
        nop
        ld *(#0x803e), trn1
        ld #0x7f00, sp
; ST1 IN SUPERVISOR MODE
        ld #0x4011, t0
        ld #0x4001, t3
        lda r3, #0x802c
        ld #0x4000, st1
        mov t0, st1
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t0, st1
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t0, st1
        nop
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t0, st1
        ld *r0, a2
        ld #0x4000, st1
        mov t0, st1
        nop
        ld *r0, a2
        ld #0x4000, st1
        mov t0, st1
        nop
        nop
        ld *r0, a2
        ld #0x4000, st1
        mov t0, st1
        mov st1, a3
        ld #0x4000, st1
        mov t0, st1
        nop
        mov st1, a3
        ld #0x4000, st1
        mov t0, st1
        nop
        nop
        mov st1, a3
        ld #0x4000, st1
        mov t0, st1
        st st1, *r1+
        ld #0x4000, st1
        mov t0, st1
        nop
        st st1, *r1+
        ld #0x4000, st1
        mov t0, st1
        nop
        nop
        st st1, *r1+
        ld #0x4000, st1
        mov t0, st1
        ld *(#0x802c), trn1
        ld #0x4000, st1
        mov t0, st1
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        mov t0, st1
        nop
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        ld *(#d + 2), st1
        mpy t1, t2, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        ld *r0, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        ld *r0, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        nop
        ld *r0, a2
        ld #0x4000, st1
        ld *(#d + 2), st1
        mov st1, a3
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        mov st1, a3
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        nop
        mov st1, a3
        ld #0x4000, st1
        ld *(#d + 2), st1
        st st1, *r1+
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        st st1, *r1+
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        nop
        st st1, *r1+
        ld #0x4000, st1
        ld *(#d + 2), st1
        ld *(#0x802c), trn1
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        ld *(#d + 2), st1
        nop
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        st t0, *r3
        mpy t1, t2, a2
        ld #0x4000, st1
        st t0, *r3
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        st t0, *r3
        nop
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        st t0, *r3
        ld *r0, a2
        ld #0x4000, st1
        st t0, *r3
        nop
        ld *r0, a2
        ld #0x4000, st1
        st t0, *r3
        nop
        nop
        ld *r0, a2
        ld #0x4000, st1
        st t0, *r3
        mov st1, a3
        ld #0x4000, st1
        st t0, *r3
        nop
        mov st1, a3
        ld #0x4000, st1
        st t0, *r3
        nop
        nop
        mov st1, a3
        ld #0x4000, st1
        st t0, *r3
        st st1, *r1+
        ld #0x4000, st1
        st t0, *r3
        nop
        st st1, *r1+
        ld #0x4000, st1
        st t0, *r3
        nop
        nop
        st st1, *r1+
        ld #0x4000, st1
        st t0, *r3
        ld *(#0x802c), trn1
        ld #0x4000, st1
        st t0, *r3
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        st t0, *r3
        nop
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        mpy t1, t2, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        ld *r0, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        ld *r0, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        ld *r0, a2
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        mov st1, a3
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        mov st1, a3
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        mov st1, a3
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        st st1, *r1+
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        st st1, *r1+
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        st st1, *r1+
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        ld *(#0x802c), trn1
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        ld *(#0x802c), trn1
        ld #0x4000, st1
; ST1 IN USER MODE
        st #0, *(#0x8180)               ; region 0: code, user execute
        st #0x4fff, *(#0x8181)
        st #0, *(#0x8182)
        st #0x8009, *(#0x8183)
        st #0x8000, *(#0x8184)          ; region 1: the core registers, user read and write
        st #0x807f, *(#0x8185)
        st #0, *(#0x8186)
        st #0xc006, *(#0x8187)
        st #0x1a00, *(#0x8188)          ; region 2: the data, user read and write
        st #0x1cff, *(#0x8189)
        st #0, *(#0x818a)
        st #0xc006, *(#0x818b)
        ld #user, reta
        st #user, *(#0x7e00)
        st #0, *(#0x7e01)
        st #0, *(#0x7e02)
        st #0x8000, *(#0x7e03)
        isync
        reti
user:   ld #0x0011, t0
        ld #0x0001, t3
        ld #0, st1
        mov t0, st1
        mpy t1, t2, a2
        ld #0, st1
        mov t0, st1
        nop
        mpy t1, t2, a2
        ld #0, st1
        mov t0, st1
        nop
        nop
        mpy t1, t2, a2
        ld #0, st1
        mov t0, st1
        ld *r0, a2
        ld #0, st1
        mov t0, st1
        nop
        ld *r0, a2
        ld #0, st1
        mov t0, st1
        nop
        nop
        ld *r0, a2
        ld #0, st1
        mov t0, st1
        mov st1, a3
        ld #0, st1
        mov t0, st1
        nop
        mov st1, a3
        ld #0, st1
        mov t0, st1
        nop
        nop
        mov st1, a3
        ld #0, st1
        mov t0, st1
        ld *(#0x802c), trn1
        ld #0, st1
        mov t0, st1
        nop
        ld *(#0x802c), trn1
        ld #0, st1
        mov t0, st1
        nop
        nop
        ld *(#0x802c), trn1
        ld #0, st1
        st t0, *r3
        mpy t1, t2, a2
        ld #0, st1
        st t0, *r3
        nop
        mpy t1, t2, a2
        ld #0, st1
        st t0, *r3
        nop
        nop
        mpy t1, t2, a2
        ld #0, st1
        st t0, *r3
        ld *r0, a2
        ld #0, st1
        st t0, *r3
        nop
        ld *r0, a2
        ld #0, st1
        st t0, *r3
        nop
        nop
        ld *r0, a2
        ld #0, st1
        st t0, *r3
        mov st1, a3
        ld #0, st1
        st t0, *r3
        nop
        mov st1, a3
        ld #0, st1
        st t0, *r3
        nop
        nop
        mov st1, a3
        ld #0, st1
        st t0, *r3
        ld *(#0x802c), trn1
        ld #0, st1
        st t0, *r3
        nop
        ld *(#0x802c), trn1
        ld #0, st1
        st t0, *r3
        nop
        nop
        ld *(#0x802c), trn1
        ld #0, st1
        mov t3, st1 || st t0, *r3
        mpy t1, t2, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        mpy t1, t2, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        mpy t1, t2, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        ld *r0, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        ld *r0, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        ld *r0, a2
        ld #0, st1
        mov t3, st1 || st t0, *r3
        mov st1, a3
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        mov st1, a3
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        mov st1, a3
        ld #0, st1
        mov t3, st1 || st t0, *r3
        ld *(#0x802c), trn1
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        ld *(#0x802c), trn1
        ld #0, st1
        mov t3, st1 || st t0, *r3
        nop
        nop
        ld *(#0x802c), trn1
halt:   b halt

        .org VECTORS + 8 * 11
        mov ssp, trn0
        reti
        .org VECTORS2 + 8 * 11
        mov vbr, trn0
        ld #VECTORS, vbr
        reti
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 10
        ld #10, trn1
        b halt
        .org VECTORS + 8 * 3
        ld #3, trn1
        b halt
        .org VECTORS2 + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS2 + 8 * 10
        ld #10, trn1
        b halt
        .org VECTORS2 + 8 * 3
        ld #3, trn1
        b halt
