; Runs from unknown memory: stores words, reads them back in a repeat block of MACs, then idles.
; Reads reach only words that were stored, and a pair read may take the next word, so the
; stores cover 0x0100 to 0x0107.
        .org 0
        lda r1, #0x0100
        ld #0x1234, t0
        ld #3, t1
        st t0, *r1+
        st t1, *r1+
        st #0x5a5a, *r1+
        st #-7, *r1+
        rpt 3
        st #0, *r1+
        lda r1, #0x0100
        ld #0x4000, t2
        rptb 2, loop_end
        rpt 3
        mac *r1+, t2, a0
loop_end: lda r1, #0x0100
        ld *r1, a1
        add a0, a1
        st a1, *(#0x0104)
        idle
