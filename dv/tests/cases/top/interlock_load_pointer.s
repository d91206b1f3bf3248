; DR-5: a pointer loaded in X or W and read in AD by the next packets (RAW hold in D)
        .data 0x1c00
d:      .word 0x0c00, 0x0c01, 0x0c02, 0x0c03, 0x0c04, 0x0c05, 0x0c06, 0x0c07
        .data 0x1c20
frame:  .word 0x0000, 0x0000, d, d+4, 0x2c00, 0x1c28, 0x1c30, 0x0000
        .data 0x2c00
h:      .word 0x0100, 0x0200, 0x0300
        .data 0x1c28
        .word 0x0aaa, 0x0bbb
        .org 0
        ld #frame, sp
        ld #0x0002, t0
        ld *sp(#2), r2
        mac *r2+, t0, a0                ; r2 read in AD right after its load
        ld *sp(#3), r3
        nop
        mac *r3+, t0, a1                ; one packet between
        ld *sp(#4), c
        mac *r2+, *c+, a2               ; coefficient pointer after its load
        ld *sp(#5), sp
        ld *sp(#0), t1                  ; sp after its load
        mov t1, r4                      ; X-stage AU write
        ld *r4, t2
        add #2, r4
        ld *r4+, t3
        ld #d+6, r5
        mov *r5+, *r2+                  ; Xmem and Ymem pointers after writes
        ldl *(#frame+2), a3
        mov.reg a3, r6                  ; low bits of an accumulator to a pointer
        ld *r6+, a3
        exp a0, t0                      ; DU write of t0
        ld *r3+t0, a2
halt:   b halt
