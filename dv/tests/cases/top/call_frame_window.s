; Calls whose frames land on core registers of the register window. Each frame writes bits 31:0
; of both registers of its pair, as 32-bit window stores do, and ret reads the four words back:
; a0 and a1 with bits 39:32 set (kept), a3 and t0, t3 and r0 (DU and AGU), a taken ccall on t1
; and t2, brc1 and rsa0 with both repeat levels inactive, and st0 and st1, where the frame's
; cfct word clears SXMD.
        .org 0
        ld #0x4010, st1                 ; SXMD set
        ldl #0x00123456, a2
        mov a2, reta
        ld #0x0077, cfct
        ldl #0x91112222, a0             ; bits 39:32 are 0xff
        ldl #0xb3334444, a1
        ldl #0xd5556666, a3
        ld #0x0101, t0
        ld #0x0202, t1
        ld #0x0303, t2
        ld #0x0404, t3
        lda r0, #0x0505

        ld #0x8004, sp                  ; frame on a0 and a1
        call sub
        mov sp, r4
        ld #0x800a, sp                  ; on a3 and t0
        call sub
        ld #0x8012, sp                  ; on t3 and r0
        call sub
        mov r0, r5
        ld #0x800e, sp                  ; on t1 and t2
        ccall.nz a1, sub
        ld #0x803a, sp                  ; on brc1 and rsa0
        call sub
        mov brc1, r6
        mov rsa0, a2
        ld #0x4000, cfct
        ld #0x802e, sp                  ; on st0 and st1
        call sub
        mov st1, r2
        ld #0x7f00, sp
        mov reta, a2
        mov cfct, r3
halt:   b halt

sub:    add #1, r7
        ret
