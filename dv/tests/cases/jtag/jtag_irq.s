; Interrupt lines raised while the core is halted and while it steps. Edge line 3 and level line
; 4 are enabled with INTM clear, so each is entered after the resume that follows. The handlers
; count their entries, and the level handler acknowledges its line before its reti. The
; testbench writes STOP over JTAG when it is done.
        .equ STOP, 0x3f00
        .equ VECTORS, 0x4000
        .equ ICFG, 0x8100
        .equ IRQ_ACK, 0x7f80            ; bench: a write to IRQ_ACK + n drops line n
        .equ COUNT3, 0x0100
        .equ COUNT4, 0x0101
        .equ OUT, 0x0110

        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x0033, *(#ICFG + 3)        ; enable, edge, priority 3
        st #0x0051, *(#ICFG + 4)        ; enable, level, priority 5
        ld #0x0100, t0
        ld #0x0203, t1
        ei
loop:   add t0, t1
        add #1, t0
        st t1, *(#OUT)
        st t0, *(#OUT+1)
        nop
        ld *(#STOP), t3
        bcc.z t3, loop
        di
        ld *(#COUNT3), a2
        ld *(#COUNT4), a3
halt:   b halt

handler3:
        ld *(#COUNT3), t2
        add #1, t2
        st t2, *(#COUNT3)
        reti

; The line falls a few cycles after the acknowledge, so the handler runs on before its reti
handler4:
        st #1, *(#IRQ_ACK + 4)
        ld *(#COUNT4), t2
        add #1, t2
        st t2, *(#COUNT4)
        rpt 11
        nop
        reti

        .org VECTORS + 8 * (16 + 3)
        b handler3
        .org VECTORS + 8 * (16 + 4)
        b handler4
