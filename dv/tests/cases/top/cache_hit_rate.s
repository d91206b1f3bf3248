; Hit throughput: one straight-line block runs twice from the ITCM and twice from the cache, each
; entered by call.l. The second external run, from resident lines, must retire the block's
; packets from the ninth to the last in the same cycles as the second ITCM run. The first eight
; are left out because the entry into external code costs one cycle more than the entry into
; ITCM code, which is not hit throughput.
; bench: +same_cycles=228:29a:100028:10009a
        .equ ICCTRL, 0x8310
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        call.l itcm_block
        call.l itcm_block
        call.l ext_block                ; misses
        call.l ext_block                ; resident
halt:   b halt

        .org 0x200
itcm_block:
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        ret

        .org 0x100000
ext_block:
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        add #1, a0
        ld #0x1234, t1 || add a0, a1
        add #2, r1 || add a1, a2
        add a1, a3
        ld #7, t2 || add a3, a0
        add #3, r2 || add a2, a1
        sub #5, a1
        add #1, r3 || add a0, a2
        ret
