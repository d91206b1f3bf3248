; Packets that write one register twice retire with one trace entry each, carrying the value
; that stands: a window store over a load of the same packet, in either order, also where it
; replaces one half of an accumulator; a window store over the step of its own pointer; and a
; load or pop into the pointer that its own operand steps, which leaves the stepped pointer.
        .equ W, 0x0200
        .org 0
        lda r0, #W
        ld #0x3a83, t1
        ld #0x4468, t2
        st t2, *r0
        lda r3, #0x8008                 ; t0
        ld *r0, t0 || st t1, *r3
        st t1, *r3 || ld *r0, t0
        ldl #0x80001234, a0
        lda r3, #0x8000                 ; a0 bits 15:0
        ld *r0, a0 || st t1, *r3
        lda r3, #0x8016                 ; r3
        st t1, *r3+                     ; the store is kept
        lda r3, #0x8016
        st t1, *r3-

        lda r2, #W
        ld *r2+, r2
        lda r2, #W
        ld *r2-, r2
        lda r2, #W
        ld *r2+t0, r2
        lda r4, #W
        ldl *r4+, r4
        ld #W + 1, sp
        pop sp
halt:   b halt
