; Mispredict penalty, target packet of 1 bytes at byte 1 of its word: a forward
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
fwd:    nop
        nop
        b skip
back:   ld #0xdead, t3
        b halt
skip:   nop
        .align 4
        nop
        bcc.z a0, back                  ; mispredicted, falls through
        nop
        nop
halt:   b halt
