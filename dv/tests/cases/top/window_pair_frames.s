; Frames on the register window. A call with sp at 0x8008 pushes reta to a2 and cfct and st1 to
; a3. A ret with sp at 0x8004 reads reta from a2 and cfct from a3. A reti with ssp at 0x8004
; reads its frame from a2 and a3. A frame on MPU region 0 is written and read back by a call and
; its ret. push and pop move a pair through the window.
        .equ MPU, 0x8180
        .org 0
        ldl #0x11112222, a2
        ldl #0x33334444, a3
        ldl #0x00000077, a0
        mov a0, reta
        ld #0x0000, cfct
        ld #0x8008, sp
        call sub1
        mov sp, r4
        mov reta, a0
        mov cfct, t3

        ldl #0x00000055, a2
        ldl #0x00000000, a3
        ld #after_ret, a0
        mov a0, reta
        ld #0x8004, sp
        ret
after_ret:
        mov reta, a1
        mov cfct, t2
        mov sp, r5

        ld #after_reti, a0
        mov a0, reta
        ldl #0x00000066, a2
        ldl #0x40000003, a3             ; st1 0x4000, cfct 3
        ld #0x8004, ssp
        reti
after_reti:
        mov reta, a1
        mov cfct, t2
        mov ssp, r5

        ld #0x8184, sp
        ldl #0x00000099, a0
        mov a0, reta
        call sub2
        mov reta, a1

        ld #0x8008, sp
        ldl #0x06060707, a0
        push a0                         ; a3 bits 31:0
        pop a1
halt:   b halt

sub1:   mov reta, a1
        ret

sub2:   mov reta, a2
        ret
