; The error NMI (watchdog timeout) is entered while the handler of level line 11 runs with
; INTM set, and both return in order
; bench: +irq_expect=11:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ WDT_CTRL, 0x8240
        .equ WDT_LOAD, 0x8241
        .equ NMI_STATUS, 0x8243
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ NMI_SEEN, 0x0100
        .equ LOG, 0x0200
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0061, *(#ICFG + 11)       ; enable, level, priority 6
        ei
        st #0x020b, *(#IRQ_RAISE)       ; line 11 held
        ld #0, t0
        rpt 40
        add #1, t0
        di
        st #0x000e, *r5+
halt:   b halt

handler11:
        st #11, *r5+
        st #1, *(#IRQ_ACK + 11)
        st #1, *(#WDT_LOAD)             ; one unit of 256 cycles
        st #1, *(#WDT_CTRL)             ; enable
wait:   ld *(#NMI_SEEN), t3
        bcc.z t3, wait
        st #0x100b, *r5+
        reti

nmi:    st #0, *(#WDT_CTRL)
        st #1, *(#NMI_STATUS)           ; bit 0, watchdog
        st #1, *(#NMI_SEEN)
        st #1, *r5+
        reti

        .org VECTORS + 8
        b nmi
        .org VECTORS + 8 * (16 + 11)
        b handler11
