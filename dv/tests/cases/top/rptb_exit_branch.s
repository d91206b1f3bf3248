; A block repeat left by a branch stays active: a later rptb takes level 1, and reaching the
; old last packet again loops back with the remaining count
        ld #3, t0
        rptb 5, end0
        add #1, t1
        aadd #1, r1
        bcc.ge r1, out                  ; leaves the body on every pass
end0:   add #1, t2
        b halt
out:    rptb 1, end1                    ; level 0 still active: this takes level 1
        add #1, r2
end1:   add #1, r3
        mov brc0, r4
        b end0                          ; back to the last packet of level 0
halt:   b halt
