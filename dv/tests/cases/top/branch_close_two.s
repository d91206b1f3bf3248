; DR-3: two conditional branches within four packets, every combination of outcomes over eight
; passes (bits 0 and 1 of a counter), adjacent and with packets between
        ld #0, t0
        lda r6, #8
pass:   mov t0, t1
        and #1, t1
        mov t0, t2
        and #2, t2
        bcc.nz t1, ja1                  ; first branch
        add #1, r1
ja1:    bcc.nz t2, ja2                  ; adjacent second branch
        add #1, r2
ja2:    bcc.z t1, b1
        add #1, r3
        nop
b1:     nop
        bcc.z t2, b2                    ; three packets after the first
        add #1, r4
b2:     bcc.nz t1, c1                   ; forward and backward mixed
        b c2
c1:     add #1, r5
c2:     add #1, t0
        aadd #-1, r6
        bcc.nz r6, pass                 ; backward loop branch
halt:   b halt
