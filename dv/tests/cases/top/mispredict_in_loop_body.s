; DR-3 and DR-4: mispredicted branches whose correct target lies inside a retained block-repeat
; body (the redirect moves only the queue read pointer), forward and backward, on alternate passes
        ld #0, t0
        rptb 7, body_end                ; 37-byte body, retained
top:    add #1, t1
        bcc.nz t0, inside               ; forward, taken on odd passes
        add #1, t2
inside: add #1, t3
        bcc.z t0, past                  ; forward, taken on even passes
        aadd #1, r1
past:   xor #1, t0
        nop
body_end: add #1, r2
        lda r5, #3
again:  add #1, r3
        aadd #-1, r5
        bcc.nz r5, again                ; backward into the same few bytes, last pass mispredicted
halt:   b halt
