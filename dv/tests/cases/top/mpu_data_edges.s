; User reads and writes at data region edges: the first and last words of a region are reached,
; the words just outside fault (slot 5 read, slot 6 write), and each fault is skipped by its handler
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .data 0x1000
rw:     .word 0x1001, 0x1002, 0x1003, 0x1004, 0x1005, 0x1006, 0x1007, 0x1008
        .word 0x1009, 0x100a, 0x100b, 0x100c, 0x100d, 0x100e, 0x100f, 0x1010
ro:     .word 0x2001, 0x2002, 0x2003, 0x2004, 0x2005, 0x2006, 0x2007, 0x2008
        .word 0x2009, 0x200a, 0x200b, 0x200c, 0x200d, 0x200e, 0x200f, 0x2010
wo:     .word 0x3001, 0x3002
        .data 0x0fff
below:  .word 0x0fff
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0, *(#MPU)                  ; region 0: code, supervisor and user execute
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x1000, *(#MPU+4)           ; region 1: 0x1000 to 0x100f, user read and write
        st #0x100f, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        st #0x1010, *(#MPU+8)           ; region 2: 0x1010 to 0x101f, user read only
        st #0x101f, *(#MPU+9)
        st #0, *(#MPU+10)
        st #0xc004, *(#MPU+11)
        st #0x1020, *(#MPU+12)          ; region 3: the single word 0x1020, user write only
        st #0x1020, *(#MPU+13)
        st #0, *(#MPU+14)
        st #0xc002, *(#MPU+15)
        isync
        ld #0xc000, st1                 ; user mode from the next packet
        ld *(#0x1000), t0               ; first word of region 1
        ld *(#0x100f), t1               ; last word of region 1
        st t0, *(#0x100f)
        st t1, *(#0x1000)
        ld *(#0x0fff), t2               ; below region 1: slot 5
        ld *(#0x1010), t2               ; first word of region 2
        ld *(#0x101f), t3               ; last word of region 2
        st t2, *(#0x1010)               ; region 2 is read only: slot 6
        st t2, *(#0x101f)               ; slot 6
        ld *(#0x1020), t3               ; region 3 is write only: slot 5
        st t0, *(#0x1020)
        st t0, *(#0x1021)               ; above every region: slot 6
        ldl *(#0x100e), a0              ; both words in region 1
        ldl *(#0x101e), a1              ; both words in region 2
        ldl *(#0x1020), a2              ; 0x1020 denied: slot 5
        stl a0, *(#0x1020)              ; 0x1021 denied: slot 6
        stl a0, *(#0x100e)
        lda r1, #0x100d
        ld *+r1(#1), a3                 ; 0x100e
        ld *+r1(#1), a3                 ; 0x100f
        ld *+r1(#1), a3                 ; 0x1010, region 2
        st a3, *+r1(#-1)                ; 0x100f
        st a3, *+r1(#0x11)              ; 0x1020 written, r1 stepped
        st a3, *+r1(#1)                 ; 0x1021: slot 6, r1 kept
        ld *+r1(#1), a3                 ; 0x1021: slot 5, r1 kept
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
        .org VECTORS + 8 * 2
        ld #2, trn1
        b stop
        .org VECTORS + 8 * 12
        ld #12, trn1
        b stop

; every faulting packet above is five bytes long
        .org 0x4100
skip:   mov reta, t2
        add #5, t2
        mov t2, reta
        reti
stop:   b stop
