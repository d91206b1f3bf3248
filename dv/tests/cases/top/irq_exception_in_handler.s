; The handler of line 3 (priority 3) takes a trap, an illegal pair and an MPU read fault with
; INTM clear and returns from each. None of these returns lowers the running level, so line 2
; (priority 2), raised at the handler's start, stays held off until the handler's own reti,
; while line 5 (priority 5) still nests. The handlers log their vector slots in order.
; bench: +irq_expect=2:1,3:1,5:1
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ MPU, 0x8180
        .equ IRQ_RAISE, 0x7fc0          ; bench: bits 5:0 line, bit 6 pulse, bits 15:8 delay
        .equ LOG, 0x0200

        .data 0x0300
done:   .word 0
        .data 0x2000
denied: .word 0x5555

        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        st #denied, *(#MPU)             ; region 0: one data word, no rights
        st #denied, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0xc000, *(#MPU+3)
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
        rpt 20
        nop
        ei
        trap
        rpt 30
        nop
        add a0, a1 !! sub a2, a3        ; one ALU: slot 2
after_pair:
        rpt 30
        nop
        ld *(#denied), t1               ; no supervisor read: slot 5
after_read:
        rpt 30
        nop
        st #0x0245, *(#IRQ_RAISE)       ; line 5 pulse, above the running level
        rpt 40
        nop
        di
        st #0x1013, *r5+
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

read_fault:
        st #5, *r5+
        ld #after_read, reta
        reti

trap_handler:
        st #11, *r5+
        reti

        .org VECTORS + 8 * 2
        b illegal
        .org VECTORS + 8 * 5
        b read_fault
        .org VECTORS + 8 * 11
        b trap_handler
        .org VECTORS + 8 * (16 + 2)
        b handler2
        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 5)
        b handler5
