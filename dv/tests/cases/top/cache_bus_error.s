; A branch target packet straddles two lines and the first beat of the second line answers
; with a bus error. The branch is first not taken, then taken: only the taken branch reaches the
; packet, which faults with slot 7 (fetch bus error). Code before the bad beat runs normally.
; bench: +fetch_error=100040:100047
        .equ VECTORS, 0x1000
        .equ ICCTRL, 0x8310
        ld #DTCM_WORDS - 0x200, ssp
        ld #VECTORS, vbr
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        b.l ext
halt:   b halt

        .org VECTORS + 8 * 7
        ld #7, trn1
        b halt
        .org VECTORS + 8 * 13
        ld #13, trn1
        b halt

        .org 0x100000
ext:    ld #0, t1
        add #1, a0
        bcc.nz t1, straddle             ; not taken
        add #1, a1
        b before
back:   ld #1, t1
        add #1, a2
        bcc.nz t1, straddle             ; taken: the packet faults
        ld #0xbad, t3
        b.l halt

        .org 0x100034
before: add #1, r1                      ; the line of the target, ahead of the bad beat
        b back

        .org 0x10003e
straddle:
        ld #0x1234, a3                  ; 0x10003e to 0x100041, bytes in the bad beat
        ld #0xdead, t3
        b.l halt
