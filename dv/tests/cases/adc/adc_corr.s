; Correlation of every block that the ADC model streams into the DTCM ring, with the kernel of
; dv/kernels/corr.s. A block's flag word holds its sequence number once DMA has written the
; block; the firmware writes the same number to the block's acknowledge word when the output
; is stored. The template and COUNT (blocks to process) are appended as .data by adc_stream.py.
        .equ N_LAGS, 32
        .equ N_TMPL, 16
        .equ BLOCK, 64                  ; samples per block
        .equ SLOTS, 4                   ; blocks in the ring
        .equ RING, 0x0600               ; 256 words, aligned to 256
        .equ TMPL, 0x1100
        .equ OUT, 0x2100                ; 64 words per slot, 32-bit r[l] at OUT + 64 x slot + 2l
        .equ OUT_WORDS, 2 * N_LAGS
        .equ FLAGS, 0x3000              ; written by DMA
        .equ ACKS, 0x3010               ; written here
        .equ COUNT, 0x3020

        .org 0
start:  ld #0x401C, st1                 ; SATD, M40, SXMD, FRCT clear
        ld #N_TMPL, bkc
        ld #TMPL, bsac
        ld #4, t1                       ; two 32-bit results per pass
        ld #1, t2                       ; sequence number of the next block
        ld *(#COUNT), t3                ; blocks left
        lda r4, #RING
        lda r5, #OUT
        lda r1, #FLAGS
        lda r0, #ACKS

        ; WAIT FOR THE BLOCK
block:  ld *r1, t0
        sub t2, t0
        bcc.nz t0, block

        ; LAG LOOP, TWO LAGS PER PASS
        ld #TMPL, c
        ld #N_TMPL-3, t0                ; rewind to the next lag pair
        amov r4, r2                     ; e[l]
        amov r4, r3
        aadd #1, r3                     ; e[l+1]
        amov r5, r6
        amov r5, r7
        aadd #2, r7
        rptb N_LAGS/2-1, lag_end
        rpt N_TMPL-3 || mpy2 a0, a1, *r2+, *r3+, *c+%
        mac2 a0, a1, *r2+, *r3+, *c+%
        mac2 a0, a1, *r2-t0, *r3-t0, *c+%
lag_end:
        stl a0, *r6+t1 || stl a1, *r7+t1

        ; ACKNOWLEDGE, NEXT SLOT
        st t2, *r0
        add #1, t2
        aadd #BLOCK, r4
        aand #0x00ff, r4
        aor #RING, r4
        aadd #BLOCK, r5
        aand #0x00ff, r5
        aor #OUT, r5
        aadd #1, r1
        aand #SLOTS-1, r1
        aor #FLAGS, r1
        aadd #1, r0
        aand #SLOTS-1, r0
        aor #ACKS, r0
        sub #1, t3
        bcc.nz t3, block

halt:   b halt
