; New external code after isync: a routine runs from the cache, the bench then overwrites its
; bytes in external memory with a second version, and after isync the new version runs. Without
; the invalidate the cached old version would run.
; bench: +ext_reload=101:100800:100400:10
        .equ ICCTRL, 0x8310
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        call.l version
        mov a0, a1
        call.l version                  ; resident
        mov a0, a2
        b swap

        .org 0x100
swap:   nop
        nop                             ; the bench rewrites the routine here
        isync
        call.l version                  ; refetched after the sweep
        mov a0, a3
        add #1, r1
halt:   b halt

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
