; 16-point radix-2 decimation-in-time FFT on Q15 complex data
;
; Inputs (placed by the generated .data text)
;   X_IN   0x0200  x[0..15] as (re, im) word pairs, aligned to 32 words
;   TW     0x1000  W^k = exp(-2 pi i k / 16) for k = 0..7 as (wr, -wr, wi) triples, Q15
; Output
;   WORK   0x0300  X[0..15] = DFT(x) / 16 as (re, im) word pairs, in natural order
;
; Every stage scales by 1/2. With FRCT clear a Q15 x Q15 product is Q30, so the
; accumulator holds (a + b W) in Q30 and its high half is (a + b W) / 2 in Q15.
; The a term enters as mas with 0x8000, adding a * 2^15. Each output is rounded (biased)
; by the last MAC and saturated to 32 bits by sth.
; st1: SATD, M40 and SXMD set, FRCT clear.

        .equ N, 16
        .equ X_IN, 0x0200
        .equ TW, 0x1000
        .equ WORK, 0x0300

        .org 0
fft:    ld #0x401C, st1

        ; BIT-REVERSED COPY
        ; With t0 = N words the reverse carry runs over address bits 4:1, so the 32-bit
        ; loads visit the points in bit-reversed order.
        lda r0, #X_IN
        lda r1, #WORK
        ld #N, t0
        rptb N-1, copy_end
        ldl *r0+t0b, a0
copy_end:
        stl a0, *r1+

        ; STAGE CONSTANTS
        ld #0x8000, t1                          ; a term multiplier
        ld #4, t0                               ; words between groups, 4h
        ld #2, t2                               ; words from a to b, 2h
        ld #N/2, t3                             ; groups per stage
        ld #3, bkc

stage:  lda r4, #TW                             ; twiddle k = 0
        lda r5, #WORK                           ; first a of j = 0
        mov t2, r7                              ; t2 and t3 are not address-stage sources
        asfta #-1, r7                           ; h twiddles in this stage

twiddle:
        mov r4, bsac
        amov r4, c
        amov r5, r0
        amov r5, r1
        aadd #1, r1
        amov r5, r2
        add t2, r2
        amov r2, r3
        aadd #1, r3
        mov t3, r6

        ; BUTTERFLY: a' = (a + bW) / 2 into a0, a2 and b' = (a - bW) / 2 into a1, a3
butterfly:
        mpy2 a0, a2, *r2, *r3, *c+%             ; br wr, bi wr
        mpy2 a1, a3, *r2, *r3, *c+%             ; -br wr, -bi wr
        mas2 a0, a3, *r3, *r2, *c               ; -bi wi, -br wi
        mac2 a1, a2, *r3, *r2, *c+%             ; +bi wi, +br wi, c back to wr
        masr *r0, t1, a0 || masr *r1, t1, a2
        masr *r0, t1, a1 || masr *r1, t1, a3
        sth a0, *r0+t0
        sth a2, *r1+t0
        sth a1, *r2+t0
        sth a3, *r3+t0
        aadd #-1, r6
        bcc.nz r6, butterfly

        ; NEXT TWIDDLE: k advances by the group count
        aadd #2, r5
        add t3, r4
        add t3, r4
        add t3, r4
        aadd #-1, r7
        bcc.nz r7, twiddle

        ; NEXT STAGE
        sfta #1, t0
        sfta #1, t2
        sfta #-1, t3
        bcc.nz t3, stage

halt:   b halt
