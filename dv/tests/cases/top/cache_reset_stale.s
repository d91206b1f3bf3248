; R2-5, a reset with stale lines: a routine runs from the cache, the bench then overwrites its
; bytes in external memory with a second version and asserts rst_ni. After reset the program
; enables the cache again and must run the second version, because the sweep after reset has
; invalidated every tag. A DTCM flag, which keeps its value through reset, selects the second
; pass.
; bench: +ext_reload=100:100800:100400:10
; bench: +xmem_reset=100:8
        .equ ICCTRL, 0x8310
        .equ FLAG, 0x0a00
        .org 0
        ld *(#FLAG), t1
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        bcc.nz t1, second
        st #1, *(#FLAG)
        call.l version                  ; misses
        mov a0, a1
        call.l version                  ; resident
        mov a0, a2
        b wait

        .org 0x80
second: call.l version                  ; the second version, refetched after the sweep
        mov a0, a3
        add #1, r1
halt:   b halt

        .org 0x100
wait:   nop                             ; the bench rewrites the routine and resets here
spin:   add #1, r3
        b spin

        .org 0x100400
version:
        ld #0x1111, a0
        add #1, r2
        ret
        nop
        nop

        .org 0x100800
        ld #0x2222, a0
        add #2, r2
        ret
        nop
        nop
