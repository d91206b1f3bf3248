; sfta, sftl and rol by a constant (0x1B), both directions, with the overflow check of left arithmetic shifts
        ldl #0x00012345, a0
        sfta a0, #8, a1
        sfta a0, #15, a2                ; leaves the 32-bit range, OV2 set
        sfta a2, #-4, a3
        sfta a0, #31, a3
        sfta a0, #-32, a1
        sftl a0, #31, a1
        sftl a1, #-20, a2
        ldl #0x80000001, a3
        sftl a3, #-1, a0
        sfta a3, #-1, a0
        rol a3, #1, a1
        rol a3, #-1, a2
        rol a3, #16, a0
        rol a3, #0, a0
        ld #0x4008, st1                 ; M40 set
        ldl #0x00012345, a0
        sfta a0, #15, a2                ; fits 40 bits
        sfta a0, #24, a2                ; leaves 40 bits
        ld #0x400c, st1                 ; M40 and SATD set
        sfta a0, #24, a3                ; saturates to 40 bits
        ld #0x4004, st1                 ; SATD, M40 clear
        sfta a0, #24, a3                ; saturates to 32 bits
halt:   b halt
