; A call inside a block-repeat body and inside a nested one: cfct saves the repeat flags, ret restores
; them, and the subroutine saves the block-repeat registers around its own rptb
        ld #0x7f00, sp
        rptb 2, body0
        add #1, t0
        call sub
        add #1, t1
body0:  add #1, t2
        rptb 1, outer
        rptb 2, inner
        call sub
inner:  add #1, r1
outer:  add #1, r2
        rpt 3
        add #1, r4
        b halt
sub:    push rea0                       ; wide pushes first, sp stays even
        push rsa0
        push brc0
        rptb 3, s_end
        add #1, r3
s_end:  nop
        pop brc0
        pop rsa0
        pop rea0
        ret
halt:   b halt
