# Hiiumaa-DSP

Hiiumaa-DSP is a dual-MAC, dual-issue 16-bit fixed-point DSP core complex in SystemVerilog for
130 nm ultrasonic sensing chips. It has 40-bit accumulators, 1 to 6 byte instructions paired
into packets of up to 6 bytes, a seven-stage interlocked pipeline and three nested
zero-overhead loops, with SECDED-protected tightly coupled memories.

```
            boot_addr_i, fetch_en_i                      irq_i     JTAG
                   |                                       |         |
   +---------------v---------------------------------+  +--v---+  +--v----+
   | hii_core                                        |  | intc |  | debug |
   |  F0 F1 F2 --> queue --> D  AD  AC1 AC2 R  X  W  |  +------+  +-------+
   |  fetch/BTB    64 B      decode agu    pfu du    |
   |  alt buffers            hazard (hold/flush)     |--> trace_o
   +----+------------------------+-----------+------+
        | fetch                  | B C D     | E F
   +----v-----+            +-----v-----------v------+
   | hii_itcm |            | hii_dmem: 16 banks,    |
   | SECDED   |            | arbiter, SECDED,       |
   +----------+            | write-back, scrubber   |
                           +------------------------+
   icache, MPU, AXI master, AXI slave, error unit: not built yet
```

## Status

Built and tested: the shared package, the primitives (RAM wrapper, SECDED, synchronizers,
clock gate), the DTCM with its bank arbiter, write-back and scrubber, the ITCM, the front end
(fetch, BTB, alternate-path buffers, instruction queue), the decoder, the address and data
units, the program flow unit and the hazard unit, wired in `hii_dsp_top`. Programs run from
the ITCM through every stage to W and match the instruction-set model after every packet.

Not built yet: the instruction cache, the external data unit and AXI master, the MPU, the
interrupt controller, the system slave, the error unit and debug. Their top-level outputs are
held idle (AXI valids and readies low, `tdo_oe_o`, `err_nmi_o`, `reset_req_o` and `halted_o`
low). Until the external data unit lands, a load from the external data window faults and a
store there is dropped. Every known gap, failing test and weakness is listed in
`dv/known_issues.txt`.

## Documents

- `doc/isa.rst`: the instruction set.
- `doc/interface.rst`: ports, maps, registers, bus behaviour, trace, resets and ordering.
- `doc/design_review.rst`: review cases and their state.
- `doc/test_plan.rst`: what each test checks.
- `syn/README.rst`: the timing runs.
- `include/hii_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step.

## Running

`make test` runs every test under Verilator and ends with a `N passed, N failed` line.
`make lint` runs Verible, Verilator `-Wall`, slang and the chip-rule lint. `make elab`
elaborates the top at its parameter ends. `make mutants` runs the deliberate test bugs of
`dv/mutants`. CI runs `bash .ci/run`, which calls `make lint elab mutants test`.
`make synth` synthesizes each unit at the IHP SG13G2 slow corner.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| conditional branch mispredict penalty, every target offset and length | at most 5 cycles | 5 cycles | `make test-penalty` |
| 64-tap FIR over 256 samples, MACs per cycle in the loop | at least 1.9 | 1.910 | `make test-kernels` |
| FIR, radix-2 FFT and correlation against NumPy integer models | bit-exact | bit-exact | `make test-kernels` |
| interrupt line to first handler packet in D | at most 14 cycles | not measured, controller not built | |
| single-bit upsets left bit-exact | at least 99.9 % | not measured, campaign not built | |
| core clock at the IHP SG13G2 slow corner, synthesis estimate | 64 MHz (15.625 ns) | met by `hii_core` (0.009 ns) and `hii_dsp_top` (0.519 ns); `hii_agu` alone misses by 0.115 ns under its port budgets, see `syn/README.rst` | `make synth` |
