; Mispredict penalty from resident cache lines, target packet of 4 bytes at byte 2 of the
; last word of a line: a forward taken branch (predicted not taken) and a backward branch not
; taken (predicted taken). The first pass loads the lines with both branches not taken, the
; second pass takes the forward branch. Every line that either path fetches, also ahead of the
; packets that run, is run on the first pass. A forward branch taken on the first pass only goes to a line that misses.
        .equ ICCTRL, 0x8310
        .data 0x1b00
d:      .word 0x0b01, 0x0b02, 0x0b03, 0x0b04
        .org 0
        lda r1, #d
        ld #0x7f00, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        ld #1, a0
        ld #1, r6
        call.l ext                      ; loads the lines
        ld #0, r6
        call.l ext                      ; from resident lines
halt:   b halt

        .org 0x100000
ext:    nop
        bcc.z r6, fwd                   ; mispredicted on the last pass
        add #1, r2

        .org 0x10002e
fwd:    ld #0x44, t1
        nop
        bcc.nz r6, cold                 ; mispredicted, misses the cache
        b bcase

        .org 0x100060
bcase:  add #1, r3
        b over
back:   ld #0xdead, t3
        b.l halt

        .org 0x100070
over:   nop                             ; the lines that the fetch after back reaches

        .org 0x100090
        nop

        .org 0x10009a
        bcc.z a0, back                  ; mispredicted on the last pass
        ld #0x44, t1
        nop

        .align 0x100                    ; fetch runs this far ahead of the branch
        ret

        .org 0x100400
cold:   add #1, r4
        b bcase
