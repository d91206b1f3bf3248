; 64-tap FIR over 256 samples, two outputs per pass on the dual MAC
;
; Inputs (placed by the generated .data text)
;   RING   0x0400  320-word sample ring on banks 0 and 1. x[-63..255] fill it from slot 150
;                  on and wrap at slot 319, so x[0] is at slot 213 and slot 149 is not read.
;   COEF   0x2000  h[0..63] Q15, on other banks than the ring with 8 or 16 banks
; Output
;   Y_OUT  0x4000  y[0..255] Q15, y[n] = sat32(rnd(sum 2 h[k] x[n-k])) bits 31:16
;
; st1: FRCT, SATD, M40 and SXMD set, biased rounding. The sum stays exact in 40 bits,
; the last tap rounds it and sth saturates it to 32 bits before taking the high half.

        .equ N_SAMPLES, 256
        .equ N_TAPS, 64
        .equ RING_SIZE, 320
        .equ X0_SLOT, 213
        .equ RING, 0x0400
        .equ COEF, 0x2000
        .equ Y_OUT, 0x4000

        .org 0
fir:    ld #0x401D, st1

        ; SAMPLE RING AND COEFFICIENT BUFFERS
        ld #RING_SIZE, bk2
        ld #RING_SIZE, bk3
        ld #RING, bsa2
        ld #RING, bsa3
        ld #N_TAPS, bkc
        ld #COEF, bsac
        ld #COEF, c
        ld #N_TAPS+1, t0                        ; last tap: back 63, on 65
        lda r2, #RING+X0_SLOT                   ; x[n]
        lda r3, #RING+X0_SLOT+1                 ; x[n+1]

        ; SAMPLE LOOP
        ; The taps walk back through the ring and the last one steps the pointers on to
        ; x[n+2] and x[n+3]. Nothing is written to the ring's banks inside the loop, so the
        ; two data reads and the coefficient read never wait for a bank.
sample_loop:
        rptb N_SAMPLES/2-1, pass_end || lda r6, #Y_OUT
        rpt N_TAPS-3 || mpy2 a0, a1, *r2-%, *r3-%, *c+%
        mac2 a0, a1, *r2-%, *r3-%, *c+%
        mac2r a0, a1, *r2+t0%, *r3+t0%, *c+%
        sth a0, *r6+
pass_end:
        sth a1, *r6+

halt:   b halt
