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
   +--+------+------------------+-----------+--------+
      |      | fetch            | B C D     | E F       NMI
   +--v---+ +v----------+  +----v-----------v-------+  +-------------+
   | ITCM | | icache    |  | hii_dmem: 16 banks,    |  | hii_err_unit|--> err_nmi_o
   |SECDED| | 2-way, 8K |  | arbiter, SECDED,       |  | capture,    |--> reset_req_o
   +--^---+ +-----+-----+  | write-back, scrubber   |  | counters,   |
      |           |        +----^-------------------+  | watchdog    |
      |     +-----v---------+   |                      +------^------+
      |     | hii_axi_master|   |     register bus            |
      |     +-----+---------+   +----------+------------------+
      |           | m_axi (64-bit)         |
   +--+------------------------------------+--+
   | hii_sys_slave: s_axi (32-bit), DMA into  |
   | ITCM, DTCM and the unit registers        |
   +------------------------------------------+
   intc, MPU, external data unit and debug: not built yet
```

## Status

Built and tested: the shared package, the primitives (RAM wrapper, SECDED, synchronizers,
clock gate), the DTCM with its bank arbiter, write-back and scrubber, the ITCM, the front end
(fetch, BTB, alternate-path buffers, instruction queue), the decoder, the address and data
units, the program flow unit and the hazard unit, the error unit, the system slave, the
instruction cache and the AXI4 master, all wired in `hii_dsp_top`. Programs run from the ITCM
and from external memory through the cache, and match the instruction-set model after every
packet. DMA reaches both memories and the unit registers through the slave. Every TCM error
is counted and captured by the error unit, and an uncorrectable error that no packet consumes
raises the error NMI, which the core takes through vector slot 1.

Not built yet: the external data unit, the MPU, the interrupt controller and debug. Their
top-level outputs are held idle (`tdo_oe_o` and `halted_o` low), and the AXI master's load and
store sources are tied off. Until the external data unit lands, a load from the external data
window faults and a store there is dropped. Every known gap, failing test and weakness is
listed in `dv/known_issues.txt`.

## Documents

- `doc/isa.rst`: the instruction set.
- `doc/interface.rst`: ports, maps, registers, bus behaviour, trace, resets and ordering.
- `doc/design_review.rst`: review cases and their state.
- `doc/test_plan.rst`: what each test checks.
- `syn/README.rst`: the timing runs.
- `include/hii_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step.

## Running

`make test` runs every test under Verilator, in parallel on every core, and ends with a
`N passed, N failed` line. `make lint` runs Verible, Verilator `-Wall`, slang and the chip-rule
lint. `make elab` elaborates the top at its parameter ends. `make mutants` runs the deliberate
test bugs of `dv/mutants`. CI runs `bash .ci/run`, which calls `make lint elab test mutants`.
`make synth` synthesizes each unit at the IHP SG13G2 slow corner, and `make coverage` writes
line, branch and covergroup figures of the CI runs to `build/coverage/report.txt`.

CI leaves out the longer runs, each a make target of its own: `make top-long` (200 random
programs of 800 packets), `make adc-long` (8 seeds of 64 ADC blocks), `make upset` (the full
upset campaign, about 45 minutes on 4 cores) and `make coverage`. CI runs their fixed-seed
subsets: 20 random programs in `test-top`, `test-adc`, and `test-upset`, `test-upset-double`
and `test-upset-reg`. The tools each step uses are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| conditional branch mispredict penalty, every target offset and length | at most 5 cycles | 5 cycles | `make test-penalty` |
| 64-tap FIR over 256 samples, MACs per cycle in the loop | at least 1.9 | 1.939 (16,384 MACs in 8,449 cycles) | `make test-kernels` |
| FIR, radix-2 FFT and correlation against NumPy integer models | bit-exact | bit-exact | `make test-kernels` |
| correlation of ADC blocks streamed through the slave, against NumPy | bit-exact | bit-exact, 8 seeds of 64 blocks | `make adc-long` |
| `rpt 63` in two `rptb` levels, `rptb \|\| lda` then an access through the pointer, back-to-back MACs | no lost cycle | none lost | `make test-cycles` |
| a `bcc.nz` loop once the BTB predicts it | no lost cycle | 4 cycles lost per pass (known issue) | `make test-cycles` |
| straight-line code from resident cache lines against the ITCM | same cycles | 28 and 28 cycles | `make test-top` (`cache_hit_rate`) |
| interrupt line to first handler packet in D | at most 14 cycles | not measured, controller not built | |
| 10,000 single-bit TCM upsets during kernel and random runs left bit-exact | at least 99.9 % | 100 % (10,000 of 10,000) | `make upset` |
| double-bit TCM upsets detected | all | 1,000 of 1,000 read after the upset, 100 of 100 never read (scrubber) | `make upset` |
| register upsets detected | all | 976 of 1,000, missed (known issues `upset-reg-*`) | `make upset` |
| RTL line and branch coverage of the CI runs (Verilator points, rtl/ only; how they are counted is in the report) | 90 % once every unit runs at the top | lines 94.2 % (917 of 973), branches 95.0 % (1,395 of 1,469) | `make coverage` |
| functional cover bins of the top-level runs | none set | 258 of 328 (78.7 %), every unhit bin listed in the report | `make coverage` |
| `.ci/run` on a clean clone | at most 10 minutes | 12.5 minutes on 8 shared cores | `bash .ci/run` |
| core clock at the IHP SG13G2 slow corner, synthesis estimate | 64 MHz (15.625 ns) | met by `hii_core` (0.124 ns) and `hii_dsp_top` (0.069 ns); `hii_agu` alone misses by 0.005 ns under its port budgets, see `syn/README.rst` | `make synth` |
