; A DU register written in W and read by the packets one, two and three behind it: an
; accumulator, t0, trn0 and st0, each written by a DU or AU result, a load, window stores and a
; DU result beside a window store, then moved, stored, used as an offset or a condition, or read
; through the register window.
        .data 0x1a00
d:      .word 0x1a10, 0x0007, 0x8a12, 0x1a13, 0x1a14, 0x1a15, 0x1a16, 0x1a17
        .data 0x1c00
out:    .word 0
        .org 0
        ldl #0x12345678, a0
        ldl #0x0fedcba9, a1
        ldl #0x00a5a5a5, a3
        ld #0x3a83, t1
        ld #0x0003, t2
        lda r0, #d + 1
        lda r1, #out
        lda r2, #d

; ACCUMULATOR
        ; DU result
        add a0, a1
        mov a1, a2
        add a0, a1
        nop
        mov a1, a2
        add a0, a1
        nop
        nop
        mov a1, a2
        add a0, a1
        stl a1, *r1+
        add a0, a1
        nop
        stl a1, *r1+
        add a0, a1
        nop
        nop
        stl a1, *r1+
        add a0, a1
        ld *(#0x8002), t3
        add a0, a1
        nop
        ld *(#0x8002), t3
        add a0, a1
        nop
        nop
        ld *(#0x8002), t3
        add a0, a1
        bcc.nz a1, n1
n1:
        add a0, a1
        nop
        bcc.nz a1, n2
n2:
        add a0, a1
        nop
        nop
        bcc.nz a1, n3
n3:
        add a0, a1
        add a1, a3
        add a0, a1
        nop
        add a1, a3
        add a0, a1
        nop
        nop
        add a1, a3
        ; MAC result
        mac t1, t2, a1
        mov a1, a2
        mac t1, t2, a1
        nop
        mov a1, a2
        mac t1, t2, a1
        nop
        nop
        mov a1, a2
        mac t1, t2, a1
        stl a1, *r1+
        mac t1, t2, a1
        nop
        stl a1, *r1+
        mac t1, t2, a1
        nop
        nop
        stl a1, *r1+
        mac t1, t2, a1
        ld *(#0x8002), t3
        mac t1, t2, a1
        nop
        ld *(#0x8002), t3
        mac t1, t2, a1
        nop
        nop
        ld *(#0x8002), t3
        mac t1, t2, a1
        bcc.nz a1, n4
n4:
        mac t1, t2, a1
        nop
        bcc.nz a1, n5
n5:
        mac t1, t2, a1
        nop
        nop
        bcc.nz a1, n6
n6:
        mac t1, t2, a1
        add a1, a3
        mac t1, t2, a1
        nop
        add a1, a3
        mac t1, t2, a1
        nop
        nop
        add a1, a3
        ; load
        ld *r0, a1
        mov a1, a2
        ld *r0, a1
        nop
        mov a1, a2
        ld *r0, a1
        nop
        nop
        mov a1, a2
        ld *r0, a1
        stl a1, *r1+
        ld *r0, a1
        nop
        stl a1, *r1+
        ld *r0, a1
        nop
        nop
        stl a1, *r1+
        ld *r0, a1
        ld *(#0x8002), t3
        ld *r0, a1
        nop
        ld *(#0x8002), t3
        ld *r0, a1
        nop
        nop
        ld *(#0x8002), t3
        ld *r0, a1
        bcc.nz a1, n7
n7:
        ld *r0, a1
        nop
        bcc.nz a1, n8
n8:
        ld *r0, a1
        nop
        nop
        bcc.nz a1, n9
n9:
        ld *r0, a1
        add a1, a3
        ld *r0, a1
        nop
        add a1, a3
        ld *r0, a1
        nop
        nop
        add a1, a3
        ; window store, bits 15:0
        lda r3, #0x8002
        st t1, *r3
        mov a1, a2
        lda r3, #0x8002
        st t1, *r3
        nop
        mov a1, a2
        lda r3, #0x8002
        st t1, *r3
        nop
        nop
        mov a1, a2
        lda r3, #0x8002
        st t1, *r3
        stl a1, *r1+
        lda r3, #0x8002
        st t1, *r3
        nop
        stl a1, *r1+
        lda r3, #0x8002
        st t1, *r3
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8002
        st t1, *r3
        ld *(#0x8002), t3
        lda r3, #0x8002
        st t1, *r3
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        st t1, *r3
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        st t1, *r3
        bcc.nz a1, n10
n10:
        lda r3, #0x8002
        st t1, *r3
        nop
        bcc.nz a1, n11
n11:
        lda r3, #0x8002
        st t1, *r3
        nop
        nop
        bcc.nz a1, n12
n12:
        lda r3, #0x8002
        st t1, *r3
        add a1, a3
        lda r3, #0x8002
        st t1, *r3
        nop
        add a1, a3
        lda r3, #0x8002
        st t1, *r3
        nop
        nop
        add a1, a3
        ; window store, bits 31:16
        lda r3, #0x8003
        st t2, *r3
        mov a1, a2
        lda r3, #0x8003
        st t2, *r3
        nop
        mov a1, a2
        lda r3, #0x8003
        st t2, *r3
        nop
        nop
        mov a1, a2
        lda r3, #0x8003
        st t2, *r3
        stl a1, *r1+
        lda r3, #0x8003
        st t2, *r3
        nop
        stl a1, *r1+
        lda r3, #0x8003
        st t2, *r3
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8003
        st t2, *r3
        ld *(#0x8002), t3
        lda r3, #0x8003
        st t2, *r3
        nop
        ld *(#0x8002), t3
        lda r3, #0x8003
        st t2, *r3
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8003
        st t2, *r3
        bcc.nz a1, n13
n13:
        lda r3, #0x8003
        st t2, *r3
        nop
        bcc.nz a1, n14
n14:
        lda r3, #0x8003
        st t2, *r3
        nop
        nop
        bcc.nz a1, n15
n15:
        lda r3, #0x8003
        st t2, *r3
        add a1, a3
        lda r3, #0x8003
        st t2, *r3
        nop
        add a1, a3
        lda r3, #0x8003
        st t2, *r3
        nop
        nop
        add a1, a3
        ; 32-bit window store
        lda r3, #0x8002
        stl a0, *r3
        mov a1, a2
        lda r3, #0x8002
        stl a0, *r3
        nop
        mov a1, a2
        lda r3, #0x8002
        stl a0, *r3
        nop
        nop
        mov a1, a2
        lda r3, #0x8002
        stl a0, *r3
        stl a1, *r1+
        lda r3, #0x8002
        stl a0, *r3
        nop
        stl a1, *r1+
        lda r3, #0x8002
        stl a0, *r3
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8002
        stl a0, *r3
        ld *(#0x8002), t3
        lda r3, #0x8002
        stl a0, *r3
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        stl a0, *r3
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        stl a0, *r3
        bcc.nz a1, n16
n16:
        lda r3, #0x8002
        stl a0, *r3
        nop
        bcc.nz a1, n17
n17:
        lda r3, #0x8002
        stl a0, *r3
        nop
        nop
        bcc.nz a1, n18
n18:
        lda r3, #0x8002
        stl a0, *r3
        add a1, a3
        lda r3, #0x8002
        stl a0, *r3
        nop
        add a1, a3
        lda r3, #0x8002
        stl a0, *r3
        nop
        nop
        add a1, a3
        ; DU result beside a window store
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        mov a1, a2
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        mov a1, a2
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        nop
        mov a1, a2
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        stl a1, *r1+
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        stl a1, *r1+
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        ld *(#0x8002), t3
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        bcc.nz a1, n19
n19:
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        bcc.nz a1, n20
n20:
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        nop
        bcc.nz a1, n21
n21:
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        add a1, a3
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        add a1, a3
        lda r3, #0x8002
        sub a0, a1 || st t1, *r3
        nop
        nop
        add a1, a3
        ; two window stores
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        nop
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        bcc.nz a1, n22
n22:
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        bcc.nz a1, n23
n23:
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        nop
        bcc.nz a1, n24
n24:
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        add a1, a3
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        add a1, a3
        lda r3, #0x8002
        lda r4, #0x8003
        st t1, *r3 || st t2, *r4
        nop
        nop
        add a1, a3
        ; 32-bit and 16-bit window stores
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        nop
        mov a1, a2
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        nop
        stl a1, *r1+
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        nop
        ld *(#0x8002), t3
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        bcc.nz a1, n25
n25:
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        bcc.nz a1, n26
n26:
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        nop
        bcc.nz a1, n27
n27:
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        add a1, a3
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        add a1, a3
        lda r3, #0x8002
        lda r4, #0x8003
        stl a0, *r3 || st t1, *r4
        nop
        nop
        add a1, a3

; T REGISTER
        ; load
        ld #3, t0
        ld *r0, t0
        mov t0, a2
        ld #3, t0
        ld *r0, t0
        nop
        mov t0, a2
        ld #3, t0
        ld *r0, t0
        nop
        nop
        mov t0, a2
        ld #3, t0
        ld *r0, t0
        st t0, *r1+
        ld #3, t0
        ld *r0, t0
        nop
        st t0, *r1+
        ld #3, t0
        ld *r0, t0
        nop
        nop
        st t0, *r1+
        ld #3, t0
        ld *r0, t0
        ld *r2+t0, t3
        ld #3, t0
        ld *r0, t0
        nop
        ld *r2+t0, t3
        ld #3, t0
        ld *r0, t0
        nop
        nop
        ld *r2+t0, t3
        ld #3, t0
        ld *r0, t0
        ld *(#0x8008), t3
        ld #3, t0
        ld *r0, t0
        nop
        ld *(#0x8008), t3
        ld #3, t0
        ld *r0, t0
        nop
        nop
        ld *(#0x8008), t3
        ld #3, t0
        ld *r0, t0
        bcc.gt t0, n28
n28:
        ld #3, t0
        ld *r0, t0
        nop
        bcc.gt t0, n29
n29:
        ld #3, t0
        ld *r0, t0
        nop
        nop
        bcc.gt t0, n30
n30:
        lda r2, #d
        ; DU result
        ld #3, t0
        exp a0, t0
        mov t0, a2
        ld #3, t0
        exp a0, t0
        nop
        mov t0, a2
        ld #3, t0
        exp a0, t0
        nop
        nop
        mov t0, a2
        ld #3, t0
        exp a0, t0
        st t0, *r1+
        ld #3, t0
        exp a0, t0
        nop
        st t0, *r1+
        ld #3, t0
        exp a0, t0
        nop
        nop
        st t0, *r1+
        ld #3, t0
        exp a0, t0
        ld *r2+t0, t3
        ld #3, t0
        exp a0, t0
        nop
        ld *r2+t0, t3
        ld #3, t0
        exp a0, t0
        nop
        nop
        ld *r2+t0, t3
        ld #3, t0
        exp a0, t0
        ld *(#0x8008), t3
        ld #3, t0
        exp a0, t0
        nop
        ld *(#0x8008), t3
        ld #3, t0
        exp a0, t0
        nop
        nop
        ld *(#0x8008), t3
        ld #3, t0
        exp a0, t0
        bcc.gt t0, n31
n31:
        ld #3, t0
        exp a0, t0
        nop
        bcc.gt t0, n32
n32:
        ld #3, t0
        exp a0, t0
        nop
        nop
        bcc.gt t0, n33
n33:
        lda r2, #d
        ; AU result in X
        ld #3, t0
        add t2, t0
        mov t0, a2
        ld #3, t0
        add t2, t0
        nop
        mov t0, a2
        ld #3, t0
        add t2, t0
        nop
        nop
        mov t0, a2
        ld #3, t0
        add t2, t0
        st t0, *r1+
        ld #3, t0
        add t2, t0
        nop
        st t0, *r1+
        ld #3, t0
        add t2, t0
        nop
        nop
        st t0, *r1+
        ld #3, t0
        add t2, t0
        ld *r2+t0, t3
        ld #3, t0
        add t2, t0
        nop
        ld *r2+t0, t3
        ld #3, t0
        add t2, t0
        nop
        nop
        ld *r2+t0, t3
        ld #3, t0
        add t2, t0
        ld *(#0x8008), t3
        ld #3, t0
        add t2, t0
        nop
        ld *(#0x8008), t3
        ld #3, t0
        add t2, t0
        nop
        nop
        ld *(#0x8008), t3
        ld #3, t0
        add t2, t0
        bcc.gt t0, n34
n34:
        ld #3, t0
        add t2, t0
        nop
        bcc.gt t0, n35
n35:
        ld #3, t0
        add t2, t0
        nop
        nop
        bcc.gt t0, n36
n36:
        lda r2, #d
        ; window store
        lda r3, #0x8008
        st t2, *r3
        mov t0, a2
        lda r3, #0x8008
        st t2, *r3
        nop
        mov t0, a2
        lda r3, #0x8008
        st t2, *r3
        nop
        nop
        mov t0, a2
        lda r3, #0x8008
        st t2, *r3
        st t0, *r1+
        lda r3, #0x8008
        st t2, *r3
        nop
        st t0, *r1+
        lda r3, #0x8008
        st t2, *r3
        nop
        nop
        st t0, *r1+
        lda r3, #0x8008
        st t2, *r3
        ld *r2+t0, t3
        lda r3, #0x8008
        st t2, *r3
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        st t2, *r3
        nop
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        st t2, *r3
        ld *(#0x8008), t3
        lda r3, #0x8008
        st t2, *r3
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        st t2, *r3
        nop
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        st t2, *r3
        bcc.gt t0, n37
n37:
        lda r3, #0x8008
        st t2, *r3
        nop
        bcc.gt t0, n38
n38:
        lda r3, #0x8008
        st t2, *r3
        nop
        nop
        bcc.gt t0, n39
n39:
        lda r2, #d
        ; DU result beside a window store
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        mov t0, a2
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        mov t0, a2
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        nop
        mov t0, a2
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        st t0, *r1+
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        st t0, *r1+
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        nop
        st t0, *r1+
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        ld *r2+t0, t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        ld *(#0x8008), t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        bcc.gt t0, n40
n40:
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        bcc.gt t0, n41
n41:
        lda r3, #0x8008
        exp a1, t0 || st t2, *r3
        nop
        nop
        bcc.gt t0, n42
n42:
        lda r2, #d
        ; load beside a window store
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        mov t0, a2
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        mov t0, a2
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        nop
        mov t0, a2
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        st t0, *r1+
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        st t0, *r1+
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        nop
        st t0, *r1+
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        ld *r2+t0, t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        ld *(#0x8008), t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        bcc.gt t0, n43
n43:
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        bcc.gt t0, n44
n44:
        lda r3, #0x8008
        ld *r0, t0 || st t2, *r3
        nop
        nop
        bcc.gt t0, n45
n45:
        lda r2, #d
        ; two window stores
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        mov t0, a2
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        mov t0, a2
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        nop
        mov t0, a2
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        st t0, *r1+
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        st t0, *r1+
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        nop
        st t0, *r1+
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        ld *r2+t0, t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        nop
        ld *r2+t0, t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        ld *(#0x8008), t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        nop
        ld *(#0x8008), t3
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        bcc.gt t0, n46
n46:
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        bcc.gt t0, n47
n47:
        lda r3, #0x8008
        lda r4, #0x8008
        st t1, *r3 || st t2, *r4
        nop
        nop
        bcc.gt t0, n48
n48:
        lda r2, #d

; TRN
        ; cmpsel
        cmpsel a0, a3, t1
        mov trn0, a2
        cmpsel a0, a3, t1
        nop
        mov trn0, a2
        cmpsel a0, a3, t1
        nop
        nop
        mov trn0, a2
        cmpsel a0, a3, t1
        st trn0, *r1+
        cmpsel a0, a3, t1
        nop
        st trn0, *r1+
        cmpsel a0, a3, t1
        nop
        nop
        st trn0, *r1+
        cmpsel a0, a3, t1
        ld *(#0x8026), t3
        cmpsel a0, a3, t1
        nop
        ld *(#0x8026), t3
        cmpsel a0, a3, t1
        nop
        nop
        ld *(#0x8026), t3
        ; window store
        lda r3, #0x8026
        st t2, *r3
        mov trn0, a2
        lda r3, #0x8026
        st t2, *r3
        nop
        mov trn0, a2
        lda r3, #0x8026
        st t2, *r3
        nop
        nop
        mov trn0, a2
        lda r3, #0x8026
        st t2, *r3
        st trn0, *r1+
        lda r3, #0x8026
        st t2, *r3
        nop
        st trn0, *r1+
        lda r3, #0x8026
        st t2, *r3
        nop
        nop
        st trn0, *r1+
        lda r3, #0x8026
        st t2, *r3
        ld *(#0x8026), t3
        lda r3, #0x8026
        st t2, *r3
        nop
        ld *(#0x8026), t3
        lda r3, #0x8026
        st t2, *r3
        nop
        nop
        ld *(#0x8026), t3
        ; cmpsel beside a window store
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        mov trn0, a2
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        mov trn0, a2
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        nop
        mov trn0, a2
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        st trn0, *r1+
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        st trn0, *r1+
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        nop
        st trn0, *r1+
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        ld *(#0x8026), t3
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        ld *(#0x8026), t3
        lda r3, #0x8026
        cmpsel a0, a3, t1 || st t2, *r3
        nop
        nop
        ld *(#0x8026), t3

; ST0
        ; add flags
        add a0, a1
        bcc c, n49
n49:
        add a0, a1
        nop
        bcc c, n50
n50:
        add a0, a1
        nop
        nop
        bcc c, n51
n51:
        add a0, a1
        bcc tc1, n52
n52:
        add a0, a1
        nop
        bcc tc1, n53
n53:
        add a0, a1
        nop
        nop
        bcc tc1, n54
n54:
        add a0, a1
        mov st0, a2
        add a0, a1
        nop
        mov st0, a2
        add a0, a1
        nop
        nop
        mov st0, a2
        add a0, a1
        st st0, *r1+
        add a0, a1
        nop
        st st0, *r1+
        add a0, a1
        nop
        nop
        st st0, *r1+
        add a0, a1
        ld *(#0x802a), t3
        add a0, a1
        nop
        ld *(#0x802a), t3
        add a0, a1
        nop
        nop
        ld *(#0x802a), t3
        ; btst
        btst #3, a0, tc1
        bcc c, n55
n55:
        btst #3, a0, tc1
        nop
        bcc c, n56
n56:
        btst #3, a0, tc1
        nop
        nop
        bcc c, n57
n57:
        btst #3, a0, tc1
        bcc tc1, n58
n58:
        btst #3, a0, tc1
        nop
        bcc tc1, n59
n59:
        btst #3, a0, tc1
        nop
        nop
        bcc tc1, n60
n60:
        btst #3, a0, tc1
        mov st0, a2
        btst #3, a0, tc1
        nop
        mov st0, a2
        btst #3, a0, tc1
        nop
        nop
        mov st0, a2
        btst #3, a0, tc1
        st st0, *r1+
        btst #3, a0, tc1
        nop
        st st0, *r1+
        btst #3, a0, tc1
        nop
        nop
        st st0, *r1+
        btst #3, a0, tc1
        ld *(#0x802a), t3
        btst #3, a0, tc1
        nop
        ld *(#0x802a), t3
        btst #3, a0, tc1
        nop
        nop
        ld *(#0x802a), t3
        ; window store
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        bcc c, n61
n61:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        bcc c, n62
n62:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        nop
        bcc c, n63
n63:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        bcc tc1, n64
n64:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        bcc tc1, n65
n65:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        nop
        bcc tc1, n66
n66:
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        mov st0, a2
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0005, t3
        st t3, *r3
        nop
        nop
        ld *(#0x802a), t3
        ; add beside a window store
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        bcc c, n67
n67:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        bcc c, n68
n68:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        nop
        bcc c, n69
n69:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        bcc tc1, n70
n70:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        bcc tc1, n71
n71:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        nop
        bcc tc1, n72
n72:
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        mov st0, a2
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0001, t3
        add a0, a1 || st t3, *r3
        nop
        nop
        ld *(#0x802a), t3
        ; btst beside a window store
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        bcc c, n73
n73:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        bcc c, n74
n74:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        nop
        bcc c, n75
n75:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        bcc tc1, n76
n76:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        bcc tc1, n77
n77:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        nop
        bcc tc1, n78
n78:
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        mov st0, a2
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        nop
        mov st0, a2
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        nop
        st st0, *r1+
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        ld *(#0x802a), t3
        lda r3, #0x802a
        ld #0x0004, t3
        btst #2, a0, tc1 || st t3, *r3
        nop
        nop
        ld *(#0x802a), t3

halt:   b halt
