; Frames across the edges of the register window. With sp at 0x8002 and at 0x8003 a call and a
; taken ccall put the reta pair in the last DTCM words and cfct and st1 on a0. With sp at 0x8082
; the frame covers the last core register word (a reserved index) and unlisted words from
; 0x8080, which read as zero and ignore writes, so ret reloads reta and cfct as zero. A trap with
; ssp at 0x8002, and one with ssp at 0x8004, push nothing and go to slot 14, whose handler
; resumes at the address in r6.
        .equ VECTORS, 0x4000
        .org 0
        ld #VECTORS, vbr
        ld #1, t0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ldl #0x11112222, a0
        ld #0x8002, sp
        call sub
        mov sp, r4
        ld *(#0x7ffe), t1
        ld *(#0x7fff), t2
        ldl #0x33334444, a0
        ld #0x8003, sp                  ; odd sp, the same frame
        ccall.nz t0, sub
        ld #0x8082, sp
        call sub
        mov reta, a3
        mov cfct, t3

        ld #0x0055, cfct
        ld #0x8002, ssp
        ld #resume, r6
        trap
        ld #0x0bad, t3                  ; not reached
resume: mov ssp, r2
        mov reta, a1
        mov cfct, r3
        mov r5, t0
        sub #1, t0
        bcc.nz t0, done                 ; the second trap has run
        ldl #0x55556666, a0
        ld #0x8004, ssp                 ; a frame wholly on a0 and a1
        ld #resume, r6
        trap
        ld #0x0bad, t3                  ; not reached
done:   mov a0, a2
halt:   b halt

sub:    add #1, r7
        mov a0, a2
        ret

fallback:
        add #1, r5
        mov r6, reta
        ld #0x7e00, ssp
        b.l resume

        .org VECTORS + 8 * 14
        b fallback
