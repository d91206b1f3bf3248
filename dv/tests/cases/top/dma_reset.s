; rst_ni in the middle of a DMA burst, while this program waits at halt. The program runs again
; after the reset and sums words that the core and DMA wrote before it: the memories keep their
; contents. RUNS counts the runs across the reset.
        .equ RUNS, 0x3f00
        .equ CORE_AREA, 0x1800          ; 64 words written by the first run
        .equ DMA_AREA, 0x2800           ; 64 words written by DMA before the reset
        .equ SUMS, 0x3f10

        ld *(#RUNS), t0
        add #1, t0
        st t0, *(#RUNS)
        sub #1, t0
        bcc.nz t0, second

        ; first run: a pattern for the second run to read
        lda r1, #CORE_AREA
        ld #0x1357, t1
        rptb 63, fill_end
        st t1, *r1+
fill_end:
        add #0x0b0b, t1
        b halt

second: lda r1, #CORE_AREA
        lda r2, #DMA_AREA
        ld #0, a0
        ld #0, a1
        rptb 63, sum_end
        add *r1+, a0
sum_end:
        add *r2+, a1
        stl a0, *(#SUMS)
        stl a1, *(#SUMS+2)
halt:   b halt

        .data RUNS
        .word 0
