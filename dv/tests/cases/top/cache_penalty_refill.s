; Mispredict from resident lines while fetch refills a line that neither path needs: the forward
; branch resolves while the sequential fetch past the routine's end misses the line at 0x1002b0,
; which two calls into the same set take out of the cache between the passes. Both paths of the
; branch are resident on the last pass, so its penalty is bounded.
        .equ ICCTRL, 0x8310
        .equ WAY_BYTES, ICACHE_KB * 512
        .org 0
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        ld #1, r6
        call.l ext                      ; loads the lines
        call.l evict_a                  ; the line at 0x1002b0 leaves the cache
        call.l evict_b
        ld #0, r6
        call.l ext                      ; from resident lines, 0x1002b0 refilled
halt:   b halt

        .org 0x100280
ext:    nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        bcc.z r6, fwd                   ; mispredicted on the last pass
        nop
        nop

        .org 0x100293
fwd:    add #1, r3
        ret

        .org 0x1002b0 + WAY_BYTES
evict_a:
        ret

        .org 0x1002b0 + 2 * WAY_BYTES
evict_b:
        ret
