; DR-3: mispredicted branches dispatched while older packets hold the pipeline (pointer interlock,
; bank conflict, memory RAW, register-window access), so the alternate fill overlaps the holds
        .data 0x3c00
d:      .word 0x3c00, 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x0006, 0x0007
        .org 0
        ld #d, sp
        ld #1, a0
        ld *sp(#0), r2                  ; pointer load
        mac *r2+, t0, a1                ; interlock hold in D
        bcc.nz a0, f1                   ; forward taken: mispredicted
        ld #0xbad, t3
f1:     lda r3, #d+2
        lda r4, #d+4
        ld *r3, t1 || ld *r4, t2        ; bank conflict hold in AC1
        bcc.nz a0, f2
        ld #0xbad, t3
f2:     st t1, *r4
        ld *r4, t2                      ; memory RAW hold
        bcc.nz a0, f3
        ld #0xbad, t3
f3:     ld *(#0x8008), t3               ; register-window access waits for commit
        bcc.nz a0, f4
        ld #0xbad, t3
f4:     ld #0x4010, st1                 ; serializing status write
        bcc.z a0, bad                   ; not taken, correctly predicted
        bcc.nz a0, f5
        ld #0xbad, t3
f5:     nop
halt:   b halt
bad:    ld #0xbad, t3
        b halt
