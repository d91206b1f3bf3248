; Mispredict whose wrong path fetches a line that misses: the layout of cache_penalty_2_2, but the
; routine ends right after the backward branch's correct path. Fetch runs ahead of that branch
; past the end of the code into lines that no pass has run, and the figure of the second pass is
; reported and not bounded. The forward branch is bounded as in cache_penalty_2_2.
        .equ ICCTRL, 0x8310
        .data 0x1b00
d:      .word 0x0b01, 0x0b02, 0x0b03, 0x0b04
        .org 0
        lda r1, #d
        ld #DTCM_WORDS - 0x100, sp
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
fwd:    add a0, a1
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
        bcc.z a0, back                  ; mispredicted, wrong path misses the cache
        add a0, a1
        nop
        ret

        .org 0x100400
cold:   add #1, r4
        b bcase
