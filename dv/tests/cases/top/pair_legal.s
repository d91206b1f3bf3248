; Legal pairs of every unit and port combination; the second instruction has P set
        .data 0x1800
d:      .word 1, 2, 3, 4, 5, 6, 7, 8
        .data 0x2800
h:      .word 0x100, 0x200, 0x300, 0x400
        .org 0
        lda r1, #d
        lda r2, #d+1
        lda r3, #0x1820
        ld #h, c
        ld #2, t0
        ld #3, t1
        ld #4, t2
        mac *r1+, t0, a0 || mac t1, t2, a1     ; MAC + MAC, one lane each
        mac t0, t1, a0 || add a2, a3           ; MAC + ALU
        mpy t0, t1, a2 || sfta a1, t0, a3      ; MAC + shifter
        mac t0, t1, a1 || add t2, r4           ; MAC + AU
        mac *r1+, t0, a0 || amov r3, r5        ; MAC + AD
        add a0, a1 || sfta a2, #1, a3          ; ALU + shifter
        add *r1, a0 || add t0, r4              ; ALU + AU
        add a0, a1 || lda r6, #0x1830          ; ALU + AD
        sftl a0, #-2, a1 || sub t0, r4         ; shifter + AU
        exp a1, t3 || aadd #1, r6              ; shifter + AD
        add t1, r4 || amov r6, r7              ; AU + AD
        mac2 a0, a1, *r1+, *r2+, *c+ || add a2, a3      ; dual MAC + ALU
        mac2 a2, a3, *r1-, *r2-, *c- || sfta a0, t0, a1 ; dual MAC + shifter
        mpy2 a0, a1, *r1, *r2, *c || cmpsel a2, a3, t0  ; dual MAC + cmpsel
        mac2 a2, a3, *r1, *r2, *c || exp a0, t3         ; dual MAC + exp
        mas2 a0, a1, *r1, *r2, *c+ || nop
        ld *r1+, t0 || ld *r2+, t1             ; two data reads
        ld *r1, t2 || st t1, *r3+              ; read and write
        st t0, *r3+ || st t1, *r6+             ; two writes
        mac *r1+, *c+, a0 || ld *r2+, t3       ; two data reads and the coefficient
        mov *r1+, *r3+ || st t0, *r6+          ; mov and a store: two writes
        bset #1, *r1, tc1 || st t1, *r7+       ; bit op write-back and a store
        btst #2, *r2, tc2 || add a0, a1        ; AU + ALU, TC2 and C
        ldl *r1+, a2 || ldl *r2+, a3           ; two 32-bit reads
        stl a2, *r3+ || stl a3, *r7+           ; two 32-bit writes
        ld *r1, t0 || sth a0, *r3+, #1         ; read + shifter store
        ldh *r2, a1 || mov.reg st0, t2         ; load + register move
        mov.reg t0, t1 || mov.reg t1, t0       ; swap: both read the state before the packet
        ld #0x4010, st1 || nop
        rpt 3 || add a0, a1                    ; rpt paired first repeats the packet after its own
        add #1, a2
        ld #1, t3 || nop
halt:   b halt
