; DR-3: three conditional branches within four packets, every outcome combination over eight passes
        ld #0, t0
        lda r6, #8
pass:   mov t0, t1
        and #1, t1
        mov t0, t2
        and #2, t2
        mov t0, t3
        and #4, t3
        bcc.nz t1, x1
x1:     bcc.nz t2, x2                   ; three adjacent branches to the next packet
x2:     bcc.nz t3, x3
x3:     add #1, r1
        bcc.z t1, y1
        add #1, r2
y1:     bcc.z t2, y2
        add #1, r3
y2:     bcc.z t3, y3
        add #1, r4
y3:     bcc.nz t3, z1                   ; three branches in four packets with a mispredict on each
        bcc.nz t2, z2
        bcc.nz t1, z3
        b z4
z1:     add #1, r5
z2:     add #1, r5
z3:     add #1, r5
z4:     add #1, t0
        aadd #-1, r6
        bcc.nz r6, pass
halt:   b halt
