; ccalls in block-repeat bodies beside rpt. Not-taken ccalls sit first in a body, right after
; the last run of a repeated packet, right after an inner loop ends, in front of the last packet
; of a body and near the end of a body too long for the queue to keep; each must leave the
; repeat counts and the loop-backs as they were. A taken ccall in the inner body saves both
; levels and the rpt state in cfct, and its ret restores them.
        .org 0
        ld #0x7f00, sp
        ld #1, t0
        cmpeq a0, a0                    ; TC1 set
        rptb 2, outer_end
        ccall.z t0, bad                 ; first packet of the outer body
        rpt 2
        add #1, t1
        ccall.z t0, bad                 ; right after the last run of the rpt
        rptb 3, inner_end
        ccall.z t0, bad                 ; first packet of the inner body
        rpt 2
        add #1, t2
        mov t2, a1
        btst #0, a1, tc2
        ccall tc2, sub                  ; taken on odd t2
        ccall ntc1, bad                 ; TC1 is set: not taken
        rpt 1
inner_end:
        add #1, r2                      ; last packet of the inner body, repeated
        ccall.z t0, bad                 ; right after the inner loop ends
outer_end:
        add #1, r3

        rptb 4, short_end
        add #1, a2
        ccall.z t0, bad                 ; in front of the last packet
short_end:
        add #1, a3

        ccall.z t0, bad
        rptb 2, one
one:    add #1, r6                      ; one-packet body right behind a ccall

        rptb 1, long_end                ; a body of 68 bytes, fetched on every pass
        add #1, r7
        add #2, r7
        add #3, r7
        add #4, r7
        add #5, r7
        add #6, r7
        add #7, r7
        add #8, r7
        add #9, r7
        add #10, r7
        add #11, r7
        add #12, r7
        add #13, r7
        add #14, r7
        ccall.z t0, bad
        ccall.nz t0, count              ; taken in a body that the queue does not keep
long_end:
        add #1, r1
        mov cfct, t3
halt:   b halt

; The caller's repeat levels are inactive here until ret restores them from cfct
sub:    rpt 2
        add #1, r4
        ret

count:  add #1, r5
        ret

bad:    ld #0x0bad, t3
        b halt
