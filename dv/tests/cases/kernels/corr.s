; Cross-correlation of a 64-sample echo with a 16-sample template at 32 lags
;
; Inputs (placed by the generated .data text)
;   ECHO    0x0600  e[0..63], 12-bit ADC samples sign-extended (lags 0 to 31 read e[0..46])
;   TMPL    0x1100  t[0..15] Q15 (DTCM block 1)
; Output
;   R_OUT   0x2100  r[0..31] as 32-bit words, low half at the even address,
;                   r[l] = sum t[k] e[l+k] as an integer (FRCT clear)
;
; st1: SATD, M40 and SXMD set, FRCT clear. With 12-bit samples the sums stay within
; 31 bits, so stl stores them exactly.

        .equ N_LAGS, 32
        .equ N_TMPL, 16
        .equ ECHO, 0x0600
        .equ TMPL, 0x1100
        .equ R_OUT, 0x2100

        .org 0
corr:   ld #0x401C, st1
        ld #N_TMPL, bkc
        ld #TMPL, bsac
        ld #TMPL, c
        ld #N_TMPL-3, t0                        ; rewind to the next lag pair
        ld #4, t1                               ; two 32-bit results per pass
        lda r2, #ECHO                           ; e[l]
        lda r3, #ECHO+1                         ; e[l+1]
        lda r7, #R_OUT+2

        ; LAG LOOP, TWO LAGS PER PASS
        rptb N_LAGS/2-1, lag_end || lda r6, #R_OUT
        rpt N_TMPL-3 || mpy2 a0, a1, *r2+, *r3+, *c+%
        mac2 a0, a1, *r2+, *r3+, *c+%
        mac2 a0, a1, *r2-t0, *r3-t0, *c+%
lag_end:
        stl a0, *r6+t1 || stl a1, *r7+t1

halt:   b halt
