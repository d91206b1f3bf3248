; Boot from external program memory with the cache disabled (its reset state): the first fetch
; after rst_ni is a refill while the tags are swept, the first packet an external load and the
; second an external store. The program then enables the cache, runs a routine twice, and the
; bench overwrites the routine with a second version and asserts rst_ni. The second boot finds
; the DTCM flag set and must run the second version.
; bench: +boot=100000
; bench: +ext_reload=100:100800:100400:10
; bench: +xmem_reset=100:8
        .equ ICCTRL, 0x8310
        .equ FLAG, 0x0a00
        .org 0x100
wait:   nop                             ; the bench rewrites the routine and resets here
spin:   add #1, r3
        b spin

        .org 0x100000
boot:   ld *(#0xc700), t0               ; first packet after reset
        st #0x0c0c, *(#0xc701)
        ld *(#FLAG), t1
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t2
        st t2, *(ICCTRL)                ; cache enable
        bcc.nz t1, second
        st #1, *(#FLAG)
        call.l version                  ; misses
        mov a0, a1
        call.l version                  ; resident
        mov a0, a2
        b.l wait

second: call.l version                  ; the second version, refetched after the sweep
        mov a0, a3
        ld *(#0xc701), r4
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
