; A register write and a register-window store of one packet that name one register: the
; window store's value is kept, and the trace names the register once. A load into t0 beside a
; window store to t0 in either order, a move and an AU result beside a window store, and a
; pointer stepped by a load beside a window store to that pointer.
        .data 0x1400
d:      .word 0x3a83, 0x1111, 0x2222, 0x3333
        .org 0
        lda r0, #d
        ld #0x4468, t1
        ld #0x0505, t2
        lda r3, #0x8008                 ; t0
        ld *r0, t0 || st t1, *r3
        mov t0, trn0
        ld #0x0606, t1
        st t1, *r3 || ld *r0, t0
        mov t0, trn1
        lda r4, #0x800a                 ; t1
        mov t2, t1 || st t0, *r4
        mov t1, trn0
        add t2, t1 || st t2, *r4
        mov t1, trn1
        lda r5, #0x800c                 ; t2
        ld *r0+, t2 || st t1, *r5       ; t2 from the window store, r0 stepped
        mov t2, trn0
        lda r6, #0x8010                 ; r0
        ld *r0+, t3 || st t2, *r6       ; r0 from the window store, not the step
        mov r0, trn1
        lda r0, #d + 2
        st t1, *r6 || ld *r0-, t3
        mov r0, trn0
        ld *r0, t0 || st t2, *r3
halt:   b halt
