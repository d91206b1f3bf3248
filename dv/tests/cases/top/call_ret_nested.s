; Calls and returns nested three deep, call.l, conditional calls taken and not taken
        ld #0x7f00, sp
        ld #2, t0
        call sub1
        add #1, t1
        call.l sub3
        ccall.nz t0, sub3               ; taken
        ccall.z t0, bad                 ; not taken
        ccall tc1, bad                  ; TC1 clear: not taken
        cmpeq a0, a0
        ccall tc1, sub3                 ; taken
        ld #0x1234, reta                ; reta is restored by ret from the frame
        call sub3
        mov reta, a2
        b halt
sub1:   add #1, r1
        call sub2
        add #1, r1
        ret
sub2:   add #1, r2
        ccall.gt t0, sub3
        add #1, r2
        ret
sub3:   add #1, r3
        mov reta, t2
        mov cfct, t3
        ret
bad:    ld #0xbad, t3
halt:   b halt
