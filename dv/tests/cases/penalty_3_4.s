; Mispredict penalty, target packet of 4 bytes at byte 3 of its word: a forward
; taken branch (predicted not taken) and a backward branch not taken (predicted taken)
        .data 0x1b00
d:      .word 0x0b01, 0x0b02, 0x0b03, 0x0b04
        .org 0
        lda r1, #d
        ld #1, a0
        ld #0, a1
        bcc.nz a0, fwd                  ; mispredicted
        ld #0xdead, t3
        ld #0xdead, t3
        .align 4
        nop
        nop
        nop
fwd:    ld #0x44, t1
        nop
        b skip
back:   ld #0xdead, t3
        b halt
skip:   nop
        .align 4
        nop
        nop
        nop
        bcc.z a0, back                  ; mispredicted, falls through
        ld #0x44, t1
        nop
halt:   b halt
