; DR-5: bk and bsa written in W and read in AD by the very next circular access
        .data 0x1f00
buf:    .word 0x0f00, 0x0f01, 0x0f02, 0x0f03, 0x0f04, 0x0f05, 0x0f06, 0x0f07
        .data 0x1f10
cfg:    .word 4, buf+2, 3
        .org 0
        lda r2, #buf+3
        ld #buf, bsa2
        ld #4, bk2
        ld *r2+%, t0                    ; wraps to buf
        ld *(#cfg+1), bsa2              ; bsa from memory
        lda r2, #buf+5
        ld *r2+%, t1                    ; wraps with the new start
        ld *(#cfg+2), bk2
        ld *r2+%, t2                    ; size 3 from memory
        ld #6, t3
        mov t3, bk3
        mov.reg r2, bsa3
        lda r3, #buf+6
        ld *r3+%, a0
        ld #buf, bsac
        ld #2, bkc
        ld #buf+1, c
        mpy *r2, *c+%, a1               ; c wraps after bkc and bsac writes
        mpy *r2, *c+%, a2
        lda r4, #buf+1
        ld #buf, bsa4
        ld #2, bk4
        mov *r4+%, *r3+%                ; Xmem wraps, Ymem wraps
halt:   b halt
