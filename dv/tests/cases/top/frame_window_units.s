; A call with sp at 0x8184 pushes its frame onto the four words of MPU region 0: the reta pair
; to its start and end, cfct and st1 to its third word and attributes, as 32-bit window stores
; do. st1 (0x4000) leaves the region disabled. ret reads the four words back.
        .equ MPU, 0x8180
        .org 0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ld #0x8184, sp
        call sub
        mov reta, a3
        mov cfct, t3
        ld *(#MPU + 2), t2
        ld *(#MPU + 3), t1
halt:   b halt

sub:    add #1, r7
        ret
