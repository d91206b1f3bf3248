; User branches around denied code: conditional branches and calls to a denied target that are
; not taken run on inside a loop, and a taken call into denied code faults with slot 4 at the
; target, which becomes reta. Supervisor code then runs outside every region
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x7000, sp
        b start
denied: ld #0xbad, t3                   ; below the user region
        b denied
start:  st #user, *(#MPU)               ; region 0: user code
        st #user_end, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x6f00, *(#MPU+4)           ; region 1: the user stack
        st #0x6fff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        ld #0x6f80, sp
        isync
        .align 4
        ld #0xc000, st1
user:   ld #3, t0
loop:   ccall.z t0, denied              ; never taken, target denied
        bcc.z t0, denied                ; never taken, target denied
        sub #1, t0
        bcc.nz t0, loop
        ld #0, t1
        ccall.z t1, after               ; taken, target denied
        ld #0xbad, t3
        .align 4
        nop
        nop
        nop
user_end: nop
after:  ld #0xbad, t3
        b after

        .org VECTORS + 8 * 4
        add #1, r7
        b h4
        .org VECTORS + 8 * 5
        ld #5, trn1
        b halt
        .org VECTORS + 8 * 6
        ld #6, trn1
        b halt

        .org 0x4100
h4:     mov reta, a2
        b.l far                         ; supervisor: outside every region is allowed
halt:   b halt
        .org 0x3000
far:    ld #0x600d, t1
        b halt
