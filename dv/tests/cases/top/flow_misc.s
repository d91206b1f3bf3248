; Supervisor flow instructions without a wait: ei, di, isync, nop, and st1 writes of INTM
        ld #0x4000, st1
        ei                              ; INTM clear
        mov st1, t0
        di                              ; INTM set
        mov st1, t1
        nop
        isync                           ; refetch the next packet
        add #1, t2
        ld #0x0000, st1                 ; INTM clear through a write
        mov st1, t3
        di
        nop
        isync
        mov st1, r1
halt:   b halt
