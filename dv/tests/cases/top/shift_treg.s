; Shifts by a t register (0x0B): signed 6-bit count from t bits 5:0
        ldl #0xf0f0a5a5, a0
        ld #4, t0
        ld #-4, t1
        ld #0x3f, t2                    ; count -1
        ld #0x0160, t3                  ; bits 5:0 give 32, read as -32
        sfta a0, t0, a1
        sfta a0, t1, a2
        sfta a0, t2, a3
        sfta a0, t3, a3
        sftl a0, t0, a1
        sftl a0, t1, a2
        sftl a0, t2, a3
        rol a0, t0, a1
        rol a0, t1, a2
        rol a0, t3, a3
        ld #0x4010, st1                 ; SXMD set
        ld #0x8000, a0
        sfta a0, t1, a1
        sftl a0, t1, a2
halt:   b halt
