; Design review R2-2 without interrupts: polling loops on the two device FIFOs. Element n of
; FIFO A has 3n in its low half. Every executed load pops exactly once, so a load on a
; mispredicted path (the loop exit after the BTB learned the loop, a forward branch taken
; against its prediction) must not reach the bus. Also 32-bit pops, pops from a repeated
; packet and a FIFO load inside a block repeat.
        .equ XPAGE, 0x8300
        .equ FIFO_A, 0xc008
        .equ FIFO_B, 0xc00c
        .org 0
        ld #0x100, t0
        st t0, *(#XPAGE)
        lda r1, #FIFO_A
        lda r2, #FIFO_B
poll:   ld *r1, t0
        mov t0, t1
        sub #30, t1
        bcc.lt t1, poll                 ; ten passes
        ld *r1, t2                      ; element 11
        bcc.ge t1, skip                 ; taken
        ld *r2, t3                      ; wrong path
        ld *r2, t3
skip:   ldl *r2, a0                     ; FIFO B, 32 bits
        ldl *(#FIFO_B), a1
        rpt 4
        add *r1, a2                     ; five pops
        rptb 3, body_end
        ld *r2, r3
        add #1, t2
body_end:
        ld *r1, r4
        ld *(#FIFO_A+1), r5             ; high half of the next element
        mov r3, t0
        bcc.nz t0, done                 ; taken, predicted not taken
        ld *r1, r6
        ld *r2, r6
done:   ld *r1, r7
halt:   b halt
