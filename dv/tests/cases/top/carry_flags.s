; Carry of add and sub out of bit 31 (M40 clear) and bit 39 (M40 set), tested by bcc c and nc
        .data 0x1700
one:    .word 0x0001
        .org 0
        ldl #0xffffffff, a0
        ld #1, a1
        add a1, a0                      ; carry out of bit 31
        bcc nc, bad
        sub a1, a1                      ; no borrow: C set
        bcc nc, bad
        ld #0, a2
        sub a1, a2                      ; a1 = 0, C set
        ld #1, a1
        sub a1, a2                      ; borrow: C clear
        bcc c, bad
        add #5, a3
        bcc c, bad
        ld #0x4008, st1                 ; M40
        ldl #0xffffffff, a0
        add a1, a0                      ; no carry out of bit 39
        bcc c, bad
        ld #0x4018, st1                 ; M40, SXMD
        ld #-1, a0                      ; all 40 bits set
        add a1, a0                      ; carry out of bit 39
        bcc nc, bad
        add *(#0x1700), a0
        ld #0, st0
        bcc c, bad
        ld #1, t3
        b halt
bad:    ld #0xbad, t3
halt:   b halt
