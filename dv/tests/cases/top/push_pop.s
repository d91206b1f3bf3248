; push and pop of 16-bit and wide registers, with sp odd and even
        ld #0x7f01, sp
        ldl #0x9456789a, a0
        ld #0x1357, t1
        ldl #0x00abcdef, reta
        push t1                         ; sp 0x7f00
        push a0                         ; sp (0x7f00) - 2
        push t1                         ; sp odd again
        push reta                       ; bit 0 cleared, then - 2
        ld #0, t1
        ld #0, a0
        ld #0, reta
        pop reta
        pop t2                          ; reads the word skipped by the wide push
        pop a1
        pop t3
        push r1
        push st1
        push brc0
        pop brc0
        pop a2                          ; wide pop of two 16-bit pushes
        push rsa0
        pop rea0
halt:   b halt
