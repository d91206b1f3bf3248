; Overlapping data regions: the highest-numbered enabled region that holds the word decides, in
; both directions, a disabled region does not count, and regions of the other space are ignored
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1200
d:      .word 0x1111, 0x2222, 0x3333, 0x4444
        .data 0x1280
e:      .word 0x5555, 0x6666
        .data 0x1290
f:      .word 0x7777
        .data 0x1300
g:      .word 0x8888
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1280, *(#MPU+4)           ; region 1: read only, inside region 3
        st #0x128f, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc004, *(#MPU+7)
        st #0x1200, *(#MPU+12)          ; region 3: read and write
        st #0x12ff, *(#MPU+13)
        st #0, *(#MPU+14)
        st #0xc006, *(#MPU+15)
        st #0x1290, *(#MPU+16)          ; region 4: read only, inside region 3
        st #0x129f, *(#MPU+17)
        st #0, *(#MPU+18)
        st #0xc004, *(#MPU+19)
        st #0x1200, *(#MPU+20)          ; region 5: disabled, no rights
        st #0x12ff, *(#MPU+21)
        st #0, *(#MPU+22)
        st #0x4000, *(#MPU+23)
        st #0x1200, *(#MPU+24)          ; region 6: program space over the same numbers, no rights
        st #0x12ff, *(#MPU+25)
        st #0, *(#MPU+26)
        st #0x8000, *(#MPU+27)
        st #0x1300, *(#MPU+28)          ; region 7: program space, data rights only
        st #0x13ff, *(#MPU+29)
        st #0x0000, *(#MPU+30)
        st #0x8006, *(#MPU+31)
        isync
        ld #0xc000, st1
        ld *(#0x1200), t0               ; region 3
        st t0, *(#0x1203)
        ld *(#0x1280), t1               ; region 3 over region 1: written
        st t1, *(#0x1281)
        ld *(#0x1290), t2               ; region 4 over region 3: read, the write faults
        st t2, *(#0x1290)
        ld *(#0x1300), t3               ; only the program region 7 holds it: slot 5
        ld #0x600d, a0
halt:   b halt

        .org VECTORS + 8 * 5
        add #1, r6
        b skip
        .org VECTORS + 8 * 6
        add #1, r7
        b skip
        .org VECTORS + 8 * 4
        ld #4, trn1
        b stop

        .org 0x4100
skip:   mov reta, t2
        add #5, t2
        mov t2, reta
        reti
stop:   b stop
