; An entry whose frame push would fault goes to slot 14 without pushing: ssp outside the DTCM,
; then a trap. The slot-14 handler sees ssp, reta, cfct and st1 reloaded and can still take a
; trap of its own, which pushes a normal frame.
        .equ VECTORS, 0x4000
        ld #VECTORS, vbr
        ld #0x1234, reta
        ld #0x0055, cfct
        ld #0x9000, ssp                 ; outside the DTCM, so the frame push faults
        trap
        ld #0xbad, t3                   ; not reached: slot 14 does not return here
halt:   b halt

fallback:
        mov ssp, r2                     ; the DTCM size in words
        mov reta, t0
        mov cfct, t1
        mov st1, t2
        ld #0x7e00, ssp
        trap                            ; a normal entry now
        add #1, r3
        b halt
trap_handler:
        add #1, r4
        reti

        .org VECTORS + 8 * 11
        b trap_handler
        .org VECTORS + 8 * 14
        b fallback
