; A ccall that falls through on most passes of a counted loop, with stores, loads and pointer
; updates right before and after it: conditions on a pointer stepped by the packet before (read
; in AD), on an accumulator written by the packet before (read in R) and on TC1, stores into the
; words the frame would take through a circular pointer, and sp read and stepped around it. A ccall that is not taken
; pushes nothing and leaves sp, reta and cfct as they were. Every fourth pass one of them is
; taken, and its subroutine returns into the same sequence.
        .data 0x2800
src:    .word 3, 1, 4, 1, 5, 9, 2, 6, 5, 3, 5, 8, 9, 7, 9, 3
        .org 0
        ld #0x7f00, sp
        ldl #0x123456, a3
        mov a3, reta                    ; frame words that a stray push would show
        ld #0x00c0, cfct
        lda r1, #src
        lda r2, #0x3000
        ld #4, bk3
        ld #0x7efc, bsa3
        lda r3, #0x7efc                 ; the frame words below sp
        ld #16, t0
        ld #1, t1
        lda r0, #1
loop:   ld *r1+, a0 || aadd r0, r2       ; both pointers stepped in AD
        ccall.z r2, bad                 ; r2 read in AD right after its step: not zero
        st t0, *r2 || add a3, a1
        ccall.lt a1, bad                ; a1 written in X by the packet before
        mov sp, t2
        st t2, *r3+%
        ccall.z r3, bad                 ; r3 read in AD right after its circular step
        add #-2, sp                     ; X-stage step of sp behind a ccall
        ccall.z t1, every4              ; t1 is 0 in every fourth pass only
        add #2, sp
        btst #0, a0, tc1
        ccall tc1, odd                  ; taken for odd samples
        st a0, *r2+ || mov t0, a2
        and #3, a2
        bcc.nz a2, next
        ld #0, t1                       ; arm the taken ccall for the next pass
        b loop_end
next:   ld #1, t1
loop_end:
        sub #1, t0
        bcc.nz t0, loop
        mov reta, a2
        mov cfct, t3
        ld *(#0x7efc), r6
halt:   b halt

; Every fourth pass, with sp two below its loop value
every4: add #1, r5
        mov sp, r4
        ret

odd:    add #1, r7
        st r7, *r2                      ; overwritten by the store after the ccall
        ret

bad:    ld #0x0bad, t3
        b halt
