; AU operations in X (0x1E, 0x32) on t, r, c and sp, with SATA clear and set
        ld #0x7ff0, t0
        ld #0x0020, t1
        ld #0x8000, t2
        add t1, t0                      ; wraps, SATA clear
        sub t1, t2
        and t1, r1
        ld #0x00f0, r2
        or r2, r3
        xor t1, r3
        mov t1, c
        mov c, sp
        sfta t1, t3                     ; shift by bits 4:0 of t1 (0)
        ld #4, t3
        ld #0x1234, r4
        sfta t3, r4
        sftl t3, r4
        ld #-4, r5
        ld #0x8000, r6
        sfta r5, r6
        sftl r5, r6
        neg t2, r7
        add #0x100, r4
        sub #1, sp
        and #0x0f0f, r4
        or #0x8000, r4
        xor #0xffff, c
        mov #0x55, t3
        sfta #-2, r4
        sftl #3, r4
        neg #5, t3
        ld #0x4020, st1                 ; SATA set
        ld #0x7ff0, t0
        add t1, t0                      ; saturates to 0x7fff
        ld #0x8000, t2
        sub t1, t2                      ; saturates to 0x8000
        neg t2, t3                      ; -(-32768) saturates
        ld #0x4000, r1
        ld #2, t1
        sfta t1, r1                     ; saturates
        add #0x7fff, r1
        sub #0x7fff, t2
        neg #0x8000, r2
halt:   b halt
