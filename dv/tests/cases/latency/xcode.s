; Line 3 rises during straight code in external memory (bench option +xmem_latency), handler in
; the ITCM, with the cache enabled or, for xcode_uncached, disabled
        .equ DELAY, 0
        .equ ICACHE_ON, 2
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ ICCTRL, 0x8310
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        ld #0x7e00, ssp
        ld #0x7d00, sp
        ld #VECTORS, vbr
        ld #ICACHE_ON, t0
        st t0, *(ICCTRL)
        st #0x0031, *(#ICFG + 3)        ; enable, level, priority 3
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        call.l ext
        di
halt:   b halt

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler

        .org 0x100000
ext:
        nop
        add #2, a1
        add #3, a0
        nop
        add #5, a0
        add #6, a1
        nop
        add #1, a1
        add #2, a0
        nop
        add #4, a0
        add #5, a1
        nop
        add #7, a1
        add #1, a0
        nop
        add #3, a0
        add #4, a1
        nop
        add #6, a1
        add #7, a0
        nop
        add #2, a0
        add #3, a1
        nop
        add #5, a1
        add #6, a0
        nop
        add #1, a0
        add #2, a1
        nop
        add #4, a1
        add #5, a0
        nop
        add #7, a0
        add #1, a1
        nop
        add #3, a1
        add #4, a0
        nop
        add #6, a0
        add #7, a1
        nop
        add #2, a1
        add #3, a0
        nop
        add #5, a0
        add #6, a1
        nop
        add #1, a1
        add #2, a0
        nop
        add #4, a0
        add #5, a1
        nop
        add #7, a1
        add #1, a0
        nop
        add #3, a0
        add #4, a1
        nop
        add #6, a1
        add #7, a0
        nop
        add #2, a0
        add #3, a1
        nop
        add #5, a1
        add #6, a0
        nop
        add #1, a0
        add #2, a1
        nop
        add #4, a1
        add #5, a0
        nop
        add #7, a0
        add #1, a1
        nop
        add #3, a1
        add #4, a0
        nop
        add #6, a0
        add #7, a1
        nop
        add #2, a1
        add #3, a0
        nop
        add #5, a0
        add #6, a1
        nop
        add #1, a1
        add #2, a0
        nop
        add #4, a0
        add #5, a1
        ret
