; Line 3 rises while packets wait on external loads (bench option +xmem_latency=28:30)
        .equ DELAY, 0
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ LOAD_FAULTS, 0x0100
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0071, *(#ICFG + 3)        ; enable, level, priority 7
        ei
        st #(DELAY * 256 + 3), *(#IRQ_RAISE)
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        ld *(#0xc000), t1
        add #1, t0
        di
halt:   b halt

; without the external data unit, a load from the window faults with slot 8
load_fault:
        ld *(#LOAD_FAULTS), t2
        add #1, t2
        st t2, *(#LOAD_FAULTS)
        mov reta, r6
        add #5, r6
        mov r6, reta
        reti

handler:
        st #1, *(#IRQ_ACK + 3)
        add #1, t3
        reti

        .org VECTORS + 8 * 8
        b load_fault

        .org VECTORS + 8 * (16 + 3)
        b handler
