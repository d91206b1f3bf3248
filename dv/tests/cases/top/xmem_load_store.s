; Loads and stores of 16 and 32 bits through the external window on XPAGE 0, 1, 0x2a5 and
; 0x7fff, pointer steps across the window, bit operations and memory moves between the DTCM
; and the window, and a store followed at once by an XPAGE write
        .equ XPAGE, 0x8300
        .data 0x0400
src:    .word 0x1357, 0x2468, 0x9abc, 0xdef0
        .org 0
        lda r1, #src
        lda r2, #0xc100
        ld #0x4010, st1                 ; SXMD set
        ld *(#0xc123), t0               ; never written: the device's own word
        ldl *(#0xc124), a0
        ld *r1+, t1
        st t1, *r2+                     ; page 0
        ld *r1+, t1
        st t1, *r2+
        ldl *r1+, a1
        stl a1, *r2+                    ; 32 bits at 0xc102
        sth a1, *r2+
        st #0x7777, *(#0xfffe)          ; top of the window
        st #0x8888, *(#0xffff)
        ld #1, t2
        st t2, *(#XPAGE)
        st #0x1111, *(#0xc100)          ; page 1
        stl a1, *(#0xc103)              ; odd address: the pair at 0xc102
        ld *(#XPAGE), r4
        ld #0x2a5, t2
        st t2, *(#XPAGE)
        st #0x2a50, *(#0xc000)
        st #0x2a51, *(#0xdfff)
        ld #0x7fff, t2
        st t2, *(#XPAGE)
        st #0x7f00, *(#0xfffe)
        ld *(#0xfffe), a2
        ld #0, t2
        st t2, *(#XPAGE)
        ld *(#0xc100), r5               ; page 0 again
        ld *(#0xc101), r6
        ldl *(#0xc102), a3
        ld *(#0xc104), r7
        ldl *(#0xfffe), a2
        ld #1, t2
        st #0x5555, *(#0xc200)          ; page 0: XPAGE changes after the store is posted
        st t2, *(#XPAGE)
        ld *(#0xc200), t0               ; page 1: never written
        ldl *(#0xc102), a0              ; page 1
        ld *(#0xc100), t1
        ld #0, t2
        st t2, *(#XPAGE)
        ld *(#0xc200), t3
        lda r3, #0xc300                 ; pointer steps through the window
        lda r1, #src
        mov *r1+, *r3+                  ; DTCM to the window
        mov *r1+, *r3+
        lda r3, #0xc300
        lda r4, #0x0500
        mov *r3+, *r4+                  ; the window to the DTCM
        mov *r3+, *r4+
        bset #3, *(#0xc300), tc1        ; read and write back through the window
        bclr #0, *(#0xc301), tc2
        bnot #15, *(#0xc302), tc1       ; the device's own word
        ld *(#0xc300), a0
        ld *(#0xc301), a1
        ld *(#0xc302), a2
        add *(#0xc101), a3              ; ALU operand from the window
        add2 *(#0xc102), a1             ; dual 16-bit operand from the window
        mpy *(#0xc100), t1, a2          ; MAC operand from the window
halt:   b halt
