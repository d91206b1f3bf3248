; rst_ni two cycles after the first beat of a refill, as the line is installed: the first call
; of a routine misses, and the bench overwrites the routine in external memory with a second
; version and asserts rst_ni. After reset the program enables the cache and must run the second
; version. A DTCM flag, which keeps its value through reset, selects the second pass.
; bench: +refill_reset=1:2:100800:100400:10
        .equ ICCTRL, 0x8310
        .equ FLAG, 0x0a00
        .org 0
        ld *(#FLAG), t1
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        bcc.nz t1, second
        st #1, *(#FLAG)
        call.l version                  ; the refill that rst_ni cuts
        ld #0xdead, t3
halt:   b halt

        .org 0x80
second: call.l version                  ; the second version
        mov a0, a3
        call.l version                  ; resident
        mov a0, a2
        b halt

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
