# Top-level test failures

Each case below was run on hii_dsp_top with the testbench in dv/tb/ and stopped at its first
mismatch with the reference model (dv/model/hii_iss.sv). Cycles count from the release of
reset, "expected" is the model's record of the packet and "seen" the retirement trace. The
design was not read to diagnose them. A random program is rerun with
`build/tb/obj/Vtb_top +random=300 +seed=N`, adding `+dump=FILE` to write its image and
`+trace` to print every retired packet. The state is that of the RTL and of the random
generator at 12:35 UTC.

## 1. X-stage AU `sfta` saturates with st1.SATA clear

- Program: dv/tests/cases/au_ops.s, packet at pc 0x000030, `sfta t3, r4` (1e 64 b0) with
  t3 = 4, r4 = 0x1234 and st1 = 0x4000.
- Cycle 46, packet 15.
- Expected: r4 = 0x2340. With SATA clear the shift wraps (isa.rst, AU operations).
- Seen: r4 = 0x8000.
- `make test-top` random programs 2, 8, 9 and 20 fail the same way, for example seed 9 at
  pc 0x4ef (t2 expected 0xdb80, seen 0x7fff) and seed 8 at pc 0x2e8 (t2 expected 0x2000, seen
  0x8000). The seen values are not even the limit of the right sign.

## 2. `mov Xmem, Ymem` with a bit operation or a second `mov Xmem, Ymem` is an illegal pair

- Program (hand-written probe):

  ```
          ld #0x7e00, ssp
          ld #0x4000, vbr
          lda r0, #0x1000
          lda r1, #0x1100
          lda r2, #0x1200
          lda r3, #0x1300
          btst #1, *r3, tc1 !! mov *r1+, *r2+
  halt:   b halt
  ```

- Cycle 30, packet 7, pc 0x000014.
- Expected: a legal packet (two data reads, one write, no shared unit or register), r1 and r2
  stepped, [0x1200] written.
- Seen: fault 2 (illegal pair).
- `make test-top` random programs 3, 5, 10, 11, 14, 16 and 19 fail the same way: for example
  seed 3 at pc 0x587 (`bclr || mov Xmem, Ymem`, bytes 1a 80 6f 9d 74 aa), seed 5 at pc 0x63b
  (`mov Xmem, Ymem || bnot`) and seed 14 at pc 0x186 (`mov Xmem, Ymem || mov Xmem, Ymem`,
  bytes 1d 7c d8 9d 00 62). `mov Xmem, Ymem` paired with `ld`, `st` or a register `mov` passes.

## 3. Combinational assertion fails at time 0 with random initial state

- Any program, built and run by `make test-top` (its run arguments include
  `+verilator+rand+reset+2`).
- Time 0, before the first clock edge, with rst_ni low.
- Expected: no assertion while the core is in reset.
- Seen: `hii_decode.sv:373: Assertion failed in tb_top.u_dut.u_core.u_decode.WindowContiguous_A`
  and the run stops, so every program fails under `make test-top`. Without the random-reset
  argument the same binaries run.

## 4. idle_wake: no wake-up from `idle`

- Program: dv/tests/cases/idle_wake.s. The testbench raises interrupt line 0 twenty cycles
  after `idle` retires and holds it until the next packet retires.
- Cycle 225: watchdog, no packet retired for 200 cycles after `idle` at pc 0x00000a.
- Expected: execution continues after `idle` (INTM is set).
- Seen: no packet retires. The interrupt controller is not built yet, so this is expected to
  fail until it is, and the reference model does not model interrupts.

## Fixed since the first run

- A store paired with `mov Xmem, Ymem` or with `bset`/`bclr`/`bnot` faulted as an illegal pair.
- A memory `btst` as the second instruction tested the first instruction's word
  (`ld *r1, t2 || btst #0, *r2, tc1`).
- The second of two AGU-file register sources in one packet read as zero
  (`mov bsa3, t2 || mov bk5, trn0` gave trn0 = 0).

## Spec question: a pairable instruction on the last byte of the ITCM

- Program (hand-written probe): `b.l 0x7ffe` to two `nop` bytes at 0x7ffe and 0x7fff, the
  last bytes of the 32 KB ITCM.
- Cycle 75, pc 0x007fff.
- Expected (model): `nop` retires. Its bytes are all in the ITCM and the model reads an
  unfetchable next byte as P clear.
- Seen: fault 13 (fetch outside every program region), presumably for the byte at 0x8000
  that decides pairing.
- isa.rst does not say which is right. If the design's behaviour is chosen, the model follows
  with a one-line change in `step()`.
