; A kernel loop stays resident in the locked way 0 while other external code at the same
; sets thrashes way 1. The kernel runs once to load, once resident, and once more after the
; thrashing code; the last two runs must take the same cycles.
; bench: +same_cycles=100:104:200:204
        .equ ICCTRL, 0x8310
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        call.l kernel                   ; loads way 0
        ld #3, t0
        st t0, *(ICCTRL)                ; lock way 0
        nop
        nop
        b first

        .org 0x100
first:  call.l kernel                   ; resident
        nop
        call.l thrash_a
        call.l thrash_b
        call.l thrash_a
        call.l thrash_b
        b second

        .org 0x200
second: call.l kernel                   ; still resident
        nop
halt:   b halt

        .org 0x100000
kernel: ld #6, t0
        ld #0, a0
kloop:  add #1, a0
        add a0, a3
        add #2, r1
        add #3, r2
        add #1, r3
        sub #1, t0
        bcc.nz t0, kloop
        ret

        .org 0x101000                   ; same sets, other tag
thrash_a:
        add #1, a1
        add #2, a1
        add #3, a1
        add #4, a1
        add #5, a1
        add #6, a1
        add #7, a1
        add #1, a1
        add #2, a1
        add #3, a1
        add #4, a1
        add #5, a1
        add #6, a1
        add #7, a1
        add #1, a1
        add #2, a1
        add #3, a1
        add #4, a1
        add #5, a1
        add #6, a1
        add #7, a1
        add #1, a1
        add #2, a1
        add #3, a1
        add #4, a1
        add #5, a1
        add #6, a1
        add #7, a1
        add #1, a1
        add #2, a1
        add #3, a1
        add #4, a1
        ret

        .org 0x102000
thrash_b:
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        add #3, a2
        add #4, a2
        add #5, a2
        add #1, a2
        add #2, a2
        ret
