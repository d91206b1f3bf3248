; Edge interrupts raised 0 to 15 cycles after a trigger that precedes a data access fault: some
; entries are injected behind the faulting packet and flushed with it, and every edge is still
; entered exactly once after the fault handler's reti
; bench: +irq_expect=7:16
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ COUNT, 0x0100
        .equ FAULTS, 0x0101
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0023, *(#ICFG + 7)        ; enable, edge, priority 2
        ld #0x0047, t0                  ; line 7 pulse, delay in bits 15:8
        ld #16, t1
        ei
loop:   st t0, *(#IRQ_RAISE)
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        ld *(#0x9000), t3               ; data access fault, slot 12
resume: add #0x0100, t0
        sub #1, t1
        bcc.nz t1, loop
        rpt 30
        nop
        di
        ld *(#COUNT), t3
halt:   b halt

handler7:
        ld *(#COUNT), t2
        add #1, t2
        st t2, *(#COUNT)
        reti

access_fault:
        ld *(#FAULTS), t2
        add #1, t2
        st t2, *(#FAULTS)
        ld #resume, reta
        reti

        .org VECTORS + 8 * 12
        b access_fault
        .org VECTORS + 8 * (16 + 7)
        b handler7
