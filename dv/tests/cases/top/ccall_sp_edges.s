; ccalls with sp at the edges of the data map and of an MPU region. A ccall that is not taken
; touches none of the words its frame would take, so it runs on at every sp. A taken one pushes
; its frame where every word is allowed and otherwise faults, with slot 12 for a word outside
; every data region and slot 6 for a word that the MPU denies, keeping sp, reta and cfct. Every
; handler logs its slot through r5 and resumes at the address in r6. A ccall that is not taken
; with its frame outside every data region is in ccall_sp_unmapped.
        .equ VECTORS, 0x4000
        .equ MPU, 0x8180
        .equ LOG, 0x0200
        .org 0
        ld #0x7e00, ssp
        ld #VECTORS, vbr
        lda r5, #LOG
        ld #1, t0
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct

; Edges of the data map, in supervisor mode
        ld #e1, r6
        ld #0xc002, sp                  ; frame from 0xbffe: two words outside every data region
        ccall.nz t0, sub                ; slot 12
e1:     ld #e2, r6
        ld #0xc003, sp                  ; odd sp, the same frame
        ccall.nz t0, sub                ; slot 12
e2:     ld #0xc004, sp                  ; frame at the bottom of the external window
        ccall.nz t0, sub
        ccall.z t0, bad
        ld #0x8000, sp                  ; frame in the last four DTCM words
        ccall.nz t0, sub
        ccall.z t0, bad
        ld #0x8004, sp                  ; a frame here would write a0 and a1 through the window
        ccall.z t0, bad
        ld #0x8002, sp                  ; and here straddle the DTCM top and the window
        ccall.z t0, bad
        ld #0x0003, sp                  ; and here wrap from the external window into the DTCM
        ccall.z t0, bad

; Edges of a user stack region
        st #0, *(#MPU)                  ; region 0: code, supervisor and user execute
        st #0x0fff, *(#MPU+1)
        st #0, *(#MPU+2)
        st #0x8009, *(#MPU+3)
        st #0x6f00, *(#MPU+4)           ; region 1: user stack, read and write
        st #0x6f7f, *(#MPU+5)
        st #0, *(#MPU+6)
        st #0xc006, *(#MPU+7)
        isync
        ld #0xc000, st1                 ; user mode
        ld #u1, r6
        ld #0x6f04, sp                  ; frame at the bottom of the region
        ccall.nz t0, sub
        ld #0x6f02, sp                  ; frame from 0x6efe, half below the region
        ccall.z t0, bad                 ; not taken: no fault
        ccall.nz t0, sub                ; slot 6
u1:     ld #u2, r6
        ld #0x6f81, sp                  ; odd sp, frame at the top of the region
        ccall.nz t0, sub
        ld #0x6f82, sp                  ; frame up to 0x6f81, half above the region
        ccall.z t0, bad
        ccall.nz t0, sub                ; slot 6
u2:     ld #0x7000, sp                  ; frame outside every region: slot 6 in user mode
        ld #u3, r6
        ccall.z t0, bad
        ccall.nz t0, sub
u3:     mov reta, a0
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
        .org VECTORS + 8 * 8
        ld #8, trn1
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
