; A call with sp at 0 after reset: the four-word frame is pushed at 0xfffc to 0xffff, the
; top of the external data window, and ret reloads reta and cfct from there.
        ld #0x1234, a0
        call sub
        ld #0x5678, a1
halt:   b halt

sub:    ld #0x9abc, a2
        ret
