; DMA writes the words that the core reads in that cycle, at many alignments: every read sees
; the old or the new word, never a mix. The testbench writes STOP when its writes are done.
        .equ RACE, 0x0a00               ; even word, and the odd word above it
        .equ RACE_ODD, 0x0b03
        .equ COPY, 0x1a00
        .equ STOP, 0x3f00

        lda r1, #RACE
        lda r2, #RACE+1
        lda r3, #RACE_ODD
        lda r4, #COPY
        ld #32, bk4
        ld #COPY, bsa4
        ld #0, a1
        ld #0, a2
        ld #0, a3

loop:   ld *r1, t0
        ld *r2, t1 || ld *r3, t2
        ldl *r1, a0
        rpt 31
        add *r1, a1                     ; the same word read in 32 cycles in a row
        add *r2, a2 || ld *r3, t3
        mov *r1, *r4+%                  ; copied words are stored and compared
        mpy *r3, t0, a3
        rpt 15
        ldl *r1, a0
        ld *(#STOP), t3
        bcc.z t3, loop

        stl a1, *(#COPY+0x40)
        stl a2, *(#COPY+0x42)
halt:   b halt
