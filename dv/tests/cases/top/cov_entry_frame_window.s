; Entry frames that lie in data regions outside the DTCM go to slot 14 without pushing: ssp in
; the external data window, then ssp two words above the top of the DTCM, so that the frame
; straddles the DTCM and the register window
        .equ VECTORS, 0x4000
        ld #VECTORS, vbr
        ld #0, t1
        ld #0xc010, ssp                 ; frame in the external data window
        trap
        ld #0xbad, t3
halt:   b halt

fallback:
        add #1, r3
        mov ssp, r2                     ; the DTCM size in words
        bcc.ne t1, done
        ld #1, t1
        ld #0x8002, ssp                 ; frame from 0x7ffe to 0x8001
        trap
        ld #0xbad, t3
done:   ld #0x7e00, ssp
        b halt

        .org VECTORS + 8 * 11
        ld #0xbad, t3
        b halt
        .org VECTORS + 8 * 14
        b fallback
