; Register parity upsets around the routes that W writes registers by. Each run flips one
; parity bit, either before the first packet or while the rpt below runs.
; - Before the first packet: a route whose packet reads the register (a DU operand, a flag
;   update of st0, cmpsel's shift of trn0, a 16-bit window store) faults there with slot 10,
;   and a route that replaces the register whole (lda, ld, exp, mpy, a 32-bit window store)
;   leaves the run bit-exact with no event.
; - During the rpt: the first read of the register after it faults with slot 10. The circular
;   step at the end is the first read of the address stage's copies of bk2 and bsa2.
        .equ VECTORS, 0x0800
        .data 0x0a00
d:      .word 0x0a01, 0x0a02, 0x0a03, 0x0a04, 0x0a05, 0x0a06, 0x0a07, 0x0a08
        .word 0x0a09, 0x0a0a, 0x0a0b, 0x0a0c, 0x0a0d, 0x0a0e, 0x0a0f, 0x0a10
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ldl #0x00123456, a0
        ld #0x0a05, t1
        ld #0x0003, t3
        lda r1, #d + 12

; ROUTES
        lda r3, #0x802a
st0_write:
        add a0, a2 || st t3, *r3
t0_write:
        exp a0, t0
        lda r3, #0x8002
a1_write:
        add a0, a1 || st t1, *r3
        lda r3, #0x800c
        lda r6, #0x800c
t2_write:
        st t1, *r3 || st t0, *r6
        lda r3, #0x8026
trn0_write:
        cmpsel a0, a3, t1 || st t3, *r3
        lda r3, #0x8028
trn1_write:
        stl a0, *r3
a3_write:
        mpy t0, t1, a3
        lda r2, #d + 2
r2_write:
        ld *r2+, r2
        lda r4, #d + 4
r4_write:
        ldl *r4+, r4
        lda r3, #0x801a
r5_write:
        mov t1, r5 || st t3, *r3
        lda r3, #0x8024
ssp_write:
        mov t1, ssp || st t3, *r3
        ld #0x7e00, ssp
        lda r3, #0x8032
cfct_write:
        st t3, *r3
        lda r3, #0x8036
brc1_write:
        mov t1, brc1 || st t3, *r3
        lda r3, #0x8030
reta_write:
        stl a0, *r3
        lda r3, #0x8044
bk2_write:
        mov t3, bk2 || st t1, *r3
        lda r3, #0x8064
bsa2_write:
        ld *r1, bsa2 || st t1, *r3

; THE UPSET LANDS HERE
delay:  rpt #200
        nop
        rpt #200
        nop

; READS
a1_read:
        mov a1, a2
t2_read:
        st t2, *r1+
trn0_read:
        mov trn0, a2
trn1_read:
        mov trn1, a2
st0_read:
        mov st0, a2
a3_read:
        mov a3, a2
t0_read:
        mov t0, a2
r2_read:
        ld *r2, a2
r4_read:
        mov r4, a2
r5_read:
        ld *r5, a2
ssp_read:
        mov ssp, a2
cfct_read:
        mov cfct, a2
brc1_read:
        mov brc1, a2
reta_read:
        mov reta, a2
bk2_read:
        mov bk2, a2
bsa2_read:
        mov bsa2, a2
circ_read:
        ld *r2+%, a2
halt:   b halt

parity_handler:
        ld #10, trn1
        b halt

        .org VECTORS + 8 * 10
        b parity_handler
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
        .org VECTORS + 8 * 14
slot14: ld #14, trn1
        b halt
