; MPU writes against code and data accesses that follow. Every data access of a younger packet
; is checked under the new map, so a store right after a grant is written and one right after a
; revoke faults (slot 6). Fetch words already queued may keep the old check until isync, so the
; program changes a program region only from code outside it, runs isync, then jumps in: after a
; grant the block runs, after a revoke it faults (slot 4), and the handler grants again, runs
; isync and returns to the block
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        st #0x1000, *(#MPU+4)           ; region 1: data, supervisor read only
        st #0x10ff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc020, *(#MPU+7)
        ld #0x0055, t0
        st #0xc030, *(#MPU+7)           ; grant supervisor write
        st t0, *(#0x1000)
        st #0xc020, *(#MPU+7)           ; revoke it
        st t0, *(#0x1001)               ; slot 6, skipped
        st #block, *(#MPU)              ; region 0: block, enabled without rights
        st #block_end, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8000, *(#MPU+3)
        isync
        st #0x8008, *(#MPU+3)           ; grant supervisor execute
        isync
        b block
back:   st #0x8000, *(#MPU+3)           ; revoke it
        isync
        b block                         ; slot 4 at block
done:   ld #0x600d, t3
halt:   b halt

        .org 0x0100
block:  add #1, a0
        add #0x10, a1
        bcc.nz r6, done
        b back
        .align 4
        nop
        nop
        nop
block_end:
        nop

        .org VECTORS + 8 * 4
        add #1, r7
        b grant
        .org VECTORS + 8 * 6
        add #1, r5
        b skip
        .org VECTORS + 8 * 2
        ld #2, trn1
        b stop
        .org VECTORS + 8 * 5
        ld #5, trn1
        b stop

        .org 0x4100
grant:  mov reta, t2
        ld #1, r6
        st #0x8008, *(#MPU+3)
        isync
        reti
; the faulting store is five bytes long
skip:   mov reta, t2
        add #5, t2
        mov t2, reta
        reti
stop:   b stop
