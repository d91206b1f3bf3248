; DR-5: t0 and t1 used as address offsets (read in AD) right after an X or W write
        .data 0x1e00
d:      .word 0x0000, 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x0006, 0x0007
        .word 0x0008, 0x0009, 0x000a, 0x000b, 0x000c, 0x000d, 0x000e, 0x000f
        .org 0
        lda r1, #d+3
        lda r2, #d
        ld *r1, t0                      ; t0 = 3 from memory
        ld *r2+t0, a0                   ; offset read in AD after the load
        add #2, t0                      ; AU write in X
        ld *r2+t0, a1
        ld *r2-t0, a2
        ld #8, t0
        ld *r2+t0b, a3                  ; bit-reversed step after the write
        mov t0, t1
        ld *r2-t1, t2
        ld #1, a3
        exp a3, t0                      ; DU write, t0 = 30
        sub #29, t0
        ld *r2+t0, t3
        ld #d, c
        ld #2, t0
        mpy *r2, *c+t0, a0              ; coefficient offset after the write
        mpy *r2, *c+t0, a1
        ld #4, t1
        mov *r2+t1, *r1+t1              ; both dual-operand offsets
        ld *r1, t0
        aadd t0, r2                     ; AD AU source after the write
        ld *r2, a2
        ld #0x7, t1
        bcc.nz t1, next                 ; condition on t after the write
        ld #0xbad, t3
next:   ld *r2-t1, a3
halt:   b halt
