; The error NMI (watchdog timeout) is entered while the handler of line 3 (priority 3) runs, and
; the NMI handler takes a trap and an illegal pair and returns from each. Those returns release
; nothing, and the NMI's own reti releases the NMI and leaves level 3 running. Line 2 (priority
; 2), raised at the start of the line 3 handler, stays held off until that handler's reti, while
; line 5 (priority 5) still nests after the NMI has returned. The handlers log their slots.
; bench: +irq_expect=2:1,3:1,5:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ WDT_CTRL, 0x8240
        .equ WDT_LOAD, 0x8241
        .equ NMI_STATUS, 0x8243
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ LOG, 0x0200

        .data 0x0300
done:   .word 0
nmi_seen:
        .word 0

        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #0x0033, *(#ICFG + 3)        ; enable, edge, priority 3
        st #0x0023, *(#ICFG + 2)        ; priority 2
        st #0x0053, *(#ICFG + 5)        ; priority 5
        ei
        st #0x0243, *(#IRQ_RAISE)       ; line 3 pulse after 2 cycles
wait:   ld *(#done), t2
        bcc.z t2, wait
        di
        st #0x00ee, *r5+
halt:   b halt

handler3:
        st #19, *r5+
        st #0x0242, *(#IRQ_RAISE)       ; line 2 pulse, below the running level
        st #1, *(#WDT_LOAD)             ; one unit of 256 cycles
        st #1, *(#WDT_CTRL)             ; enable
nmi_wait:
        ld *(#nmi_seen), t2
        bcc.z t2, nmi_wait
        ei
        rpt 40
        nop
        st #0x0245, *(#IRQ_RAISE)       ; line 5 pulse, above the running level
        rpt 40
        nop
        di
        st #0x1013, *r5+
        reti

nmi:    st #0, *(#WDT_CTRL)
        st #1, *(#NMI_STATUS)           ; bit 0, watchdog
        st #1, *r5+
        trap
        add a0, a1 !! sub a2, a3        ; one ALU: slot 2
after_pair:
        rpt 30
        nop
        st #0x1001, *r5+
        st #1, *(#nmi_seen)
        reti

handler2:
        st #18, *r5+
        st #1, *(#done)
        reti

handler5:
        st #21, *r5+
        reti

illegal:
        st #2, *r5+
        ld #after_pair, reta
        reti

trap_handler:
        st #11, *r5+
        reti

        .org VECTORS + 8
        b nmi
        .org VECTORS + 8 * 2
        b illegal
        .org VECTORS + 8 * 11
        b trap_handler
        .org VECTORS + 8 * (16 + 2)
        b handler2
        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 5)
        b handler5
