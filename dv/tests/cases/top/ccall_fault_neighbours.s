; ccalls beside packets that fault, in supervisor mode. A not-taken ccall commits nothing and
; leaves a younger faulting packet to fault as usual (an illegal pair, a P bit after the
; unpairable ccall, an MPU read denial); a ccall behind an older faulting packet never runs,
; taken or not; a taken ccall whose frame a region denies faults with slot 6 and keeps sp, reta
; and cfct, also when a younger packet would fault. Every handler logs its slot through r5 and
; resumes at the address in r6.
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .equ READ_ONLY, 0x6000          ; region 0: supervisor read only
        .equ NO_ACCESS, 0x6100          ; region 1: no access
        .equ LOG, 0x0200
        .data READ_ONLY
        .word 0x1111, 0x2222
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        ld #0x7f00, sp
        lda r5, #LOG
        st #READ_ONLY, *(#MPU)
        st #READ_ONLY + 0xff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0xc020, *(#MPU+3)           ; enable, data, SR
        st #NO_ACCESS, *(#MPU+4)
        st #NO_ACCESS + 0xff, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc000, *(#MPU+7)           ; enable, data
        ld #1, t0
        ldl #0x00abcdef, a2
        mov a2, reta
        ld #0x0055, cfct

        ld #c1, r6
        ccall.z t0, bad                 ; not taken
        add a0, a1 !! sub a2, a3        ; two ALU instructions: slot 2
c1:     ld #c2, r6
        ccall.z t0, bad !! add #1, t2   ; not taken, then a packet that starts with P set: slot 2
c2:     ld #c3, r6
        ccall.nz t0, sub !! add #1, t2  ; taken: sub returns to the packet with P set, slot 2
c3:     ld #c4, r6
        st t0, *(#READ_ONLY)            ; supervisor store denied: slot 6
        ccall.nz t0, bad                ; behind the fault, never runs
c4:     ld #c5, r6
        st t0, *(#READ_ONLY+1)          ; slot 6
        ccall.z t0, bad                 ; not taken and behind the fault
        ld #0x0bad, t3
c5:     ld #c6, r6
        ccall.z t0, bad
        ld *(#NO_ACCESS), t1            ; supervisor read denied: slot 5
c6:     ld #c7, r6
        ld *(#0x9000), t1               ; outside every data region: slot 12
        ccall.nz t0, bad
c7:     ld #c8, r6
        ld #READ_ONLY + 0x80, sp        ; frame at 0x607c, read only
        ccall.z t0, bad                 ; not taken: no frame, no fault
        ccall.nz t0, sub                ; taken: frame denied, slot 6
c8:     ld #c9, r6
        ld #NO_ACCESS + 2, sp           ; frame from 0x60fe, across the edge of both regions
        ccall.nz t0, sub                ; slot 6
c9:     ld #c10, r6
        ld #NO_ACCESS + 0x102, sp       ; frame from 0x61fe, half in region 1, half outside
        ccall.nz t0, sub                ; slot 6
        add a0, a1 !! sub a2, a3        ; younger than the fault, never reached
c10:    ld #c11, r6
        ld #0x7f00, sp
        ccall.nz t0, sub                ; frame allowed
        ld *(#NO_ACCESS+1), t1          ; after the return: slot 5
c11:    mov reta, a0
        mov cfct, t3
        mov sp, r4
halt:   b halt

sub:    add #1, r7
        ret

bad:    ld #0x0bad, t3
        b halt

resume: st trn1, *r5+
        mov r6, reta
        reti

        .org VECTORS + 8 * 1
        ld #1, trn1
        b resume
        .org VECTORS + 8 * 2
        ld #2, trn1
        b resume
        .org VECTORS + 8 * 3
        ld #3, trn1
        b resume
        .org VECTORS + 8 * 4
        ld #4, trn1
        b resume
        .org VECTORS + 8 * 5
        ld #5, trn1
        b resume
        .org VECTORS + 8 * 6
        ld #6, trn1
        b resume
        .org VECTORS + 8 * 9
        ld #9, trn1
        b resume
        .org VECTORS + 8 * 10
        ld #10, trn1
        b resume
        .org VECTORS + 8 * 12
        ld #12, trn1
        b resume
        .org VECTORS + 8 * 14
        ld #14, trn1
        b resume
