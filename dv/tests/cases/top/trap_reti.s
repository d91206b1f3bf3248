; Software trap from supervisor code: slot 11, return to the next packet, frame on ssp, nested trap
        .equ VECTORS, 0x4000
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x1234, reta
        ld #0x0055, cfct
        trap
        add #1, t0
        trap
        add #1, t0
        mov reta, t2                    ; restored from the frame
        mov cfct, t3
        b halt
handler:
        add #1, r1
        mov ssp, r2
        bcc.ne t1, inner_done
        ld #1, t1
        trap                            ; nested trap from the handler
inner_done:
        reti
halt:   b halt

        .org VECTORS + 8 * 11
        b handler
        .org VECTORS + 8 * 2
        ld #2, trn1
        b halt
