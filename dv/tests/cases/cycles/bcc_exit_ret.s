; A loop whose bcc.nz falls through into a ret: the exit is a mispredict once the BTB has
; learned the branch, and the ret is the first packet of the restart
        ld #DTCM_WORDS - 0x100, sp
        call sub
after:  b after

        .align 0x40
sub:    ld #8, t1
loop:   nop
        sub #1, t1
branch: bcc.nz t1, loop
        ret
