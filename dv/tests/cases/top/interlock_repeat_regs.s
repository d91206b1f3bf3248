; DR-5: repeat registers written in W, and a trap handler that saves, reuses and restores them
; before returning into the running block repeat
        .equ VECTORS, 0x4000
        .data 0x2200
frame:  .word 2
        .org 0
        ld #0x7e00, ssp
        ld #0x7f00, sp
        ld #VECTORS, vbr
        rptb 4, body_end
        add #1, t0
        trap                            ; handler uses rptb level 0 itself
        add #1, t1
body_end: add #1, t2
        ld *(#frame), brc0              ; brc0 from memory, then a loop that reloads it
        rptb 3, end2
        add #1, r1
end2:   add #1, r2
        mov brc0, t3
        rptb 1, o_end
        add #1, r3
        rptb 2, i_end
        mov brc1, r4                    ; counter read inside the inner body
i_end:  add #1, r5
o_end:  mov brc0, r6
halt:   b halt

handler:
        push rea0                       ; wide pushes first, sp stays even
        push rsa0
        push brc0
        rptb 2, h_end
        add #1, t3
h_end:  add #1, t3
        pop brc0
        pop rsa0
        pop rea0
        reti

        .org VECTORS + 8 * 11
        b handler
        .org VECTORS + 8 * 2
        b halt
        .org VECTORS + 8 * 3
        b halt
