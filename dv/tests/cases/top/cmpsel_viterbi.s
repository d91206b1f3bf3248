; cmpsel add-compare-select butterflies, decision bits into trn0 and trn1, lane saturation
        ldl #0x00100020, a2
        ld #5, t0
        cmpsel a2, a3, t0
        cmpsel a3, a2, t0
        ld #-40, t1
        cmpsel a2, a3, t1
        cmpsel a3, a3, t1, trn1
        ldl #0x7ff08010, a0
        ld #0x20, t2
        cmpsel a0, a1, t2               ; u wraps
        ld #0x4004, st1                 ; SATD set
        cmpsel a0, a1, t2, trn1         ; u saturates
        ldl #0x12345678, a0
        ld #0, t3
        cmpsel a0, a1, t3
        rpt 7
        cmpsel a1, a1, t0
halt:   b halt
