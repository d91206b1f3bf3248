; Calls between the ITCM and external code: call.l from the ITCM into an external routine that
; calls back into the ITCM, and a conditional call inside external code, nested three deep
        .equ ICCTRL, 0x8310
        ld #DTCM_WORDS - 0x100, sp
        ld #2, t0
        st t0, *(ICCTRL)                ; cache enable
        call.l ext_sub
        add #1, r1
        call.l ext_sub                  ; second call hits
        add #1, r1
        mov reta, a3
halt:   b halt

itcm_leaf:
        add #0x10, a1
        mov reta, t2
        ret

        .org 0x100000
ext_sub:
        add #1, a0
        call.l itcm_leaf
        add #1, a0
        ld #1, t1
        ccall.nz t1, ext_leaf           ; taken
        ccall.z t1, bad                 ; not taken
        add #1, a2
        ret

        .org 0x100200
ext_leaf:
        add #0x100, a0
        mov reta, t3
        ret

bad:    ld #0xbad, t3
        b.l halt
