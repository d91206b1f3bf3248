; 16-point radix-2 FFT passes: bit-reversed reordering (mode 7 on 32-bit operands), stage 1
; (twiddle 1, add2 and sub2), stage 2 (twiddles 1 and -j, rol and addsub or subadd) and stage 3
; (twiddles W16^0, W16^2, W16^4, W16^6 by rounded fractional MACs). A complex point is one 32-bit
; word pair: real part at the even address (bits 15:0), imaginary part at the odd address.
; Input at 0x4000, result of the three stages in place at 0x4040. Dual lanes wrap (SATD clear).
        .data 0x4000
in:
        .word 0x02a6, 0x00d1, 0x002b, 0xff09, 0xfce9, 0x03ac, 0xff0c, 0x00dd
        .word 0xfdab, 0xffcf, 0xff89, 0x038e, 0x0207, 0xfef5, 0xfeaf, 0xfdd9
        .word 0xfeaa, 0xffdc, 0xffda, 0x032a, 0xfcef, 0x010e, 0x0365, 0x028d
        .word 0x03b4, 0xff18, 0xfd9e, 0x00ad, 0xfcd3, 0x0196, 0xfdcf, 0x02e7
        .data 0x6000
tw:
        .word 0x7fff, 0x0000, 0x5a82, 0xa57e, 0x0000, 0x8001, 0xa57e, 0xa57e
        .org 0
        ld #0x4001, st1                 ; FRCT, biased rounding

; BIT-REVERSED COPY
        lda r1, #in
        lda r2, #0x4040
        ld #16, t0
        rptb 15, rev_end
        ldl *r1+t0b, a0
rev_end: stl a0, *r2+

; STAGE 1
        lda r2, #0x4040
        lda r3, #0x4042
        ld #4, t1
        rptb 7, s1_end
        ldl *r2, a0
        mov a0, a1
        add2 *r3, a0
        sub2 *r3, a1
s1_end: stl a0, *r2+t1 || stl a1, *r3+t1

; STAGE 2
        lda r2, #0x4040
        lda r3, #0x4044
        ld #6, t1
        rptb 3, s2_end
        ldl *r2, a0
        mov a0, a1
        add2 *r3, a0
        sub2 *r3, a1
        stl a0, *r2+ || stl a1, *r3+
        ldl *r3, a2
        rol a2, #16, a2                 ; swap lanes: x1i low, x1r high
        ldl *r2, a0
        mov a0, a1
        subadd a2, a0                   ; x0 - j x1
        addsub a2, a1                   ; x0 + j x1
s2_end: stl a0, *r2+t1 || stl a1, *r3+t1

; STAGE 3
        lda r2, #0x4040
        lda r3, #0x4048
        ld #8, t2
        rptb 1, s3_group
        amov #tw, r4
        rptb 3, s3_end
        ld *r3, t0                      ; x1r
        ld *r3(#1), t1                  ; x1i
        mpy *r4, t0, a2                 ; wr x1r
        masr *r4(#1), t1, a2            ; - wi x1i, rounded
        mpy *r4, t1, a3                 ; wr x1i
        macr *r4(#1), t0, a3            ; + wi x1r, rounded
        sfta a2, #-16, a2
        and #0xffff, a2
        sftl a3, #-16, a3
        sftl a3, #16, a3
        or a2, a3                       ; T packed: real low, imaginary high
        ldl *r2, a0
        mov a0, a1
        add2 a3, a0
        sub2 a3, a1
        aadd #2, r4
s3_end: stl a0, *r2+ || stl a1, *r3+
        aadd #8, r2
s3_group: aadd #8, r3
halt:   b halt
