# Hiiumaa-DSP

Hiiumaa-DSP is a dual-MAC, dual-issue 16-bit fixed-point DSP core complex in SystemVerilog for
130 nm ultrasonic sensing chips. It has 40-bit accumulators, 1 to 6 byte instructions paired
into packets of up to 6 bytes, a seven-stage interlocked pipeline and three nested
zero-overhead loops, with SECDED-protected tightly coupled memories.

```
            boot_addr_i, fetch_en_i                 irq_i          JTAG (tck_i)
                   |                                  |                 |
   +---------------v-------------------------+   +----v-----+   +-------v--------+
   | hii_core                                |<--| hii_intc |   | hii_jtag_tap   |
   |  F0 F1 F2 -> queue -> D AD AC1 AC2 R X W|   +----------+   | hii_dbg_cdc    |
   |  fetch/BTB   64 B     decode agu pfu du |<-- hii_mpu      | hii_dbg: run   |
   |  alt buffers          hazard, run ctrl  |<-------------------| control, mem |--> halted_o
   +--+------+--------------+--------+------++                  +---+--------+--+
      |      | fetch        | B C D  | E F   | R loads, W stores     |        |
   +--v---+ +v----------+ +-v--------v----+ +v---------+  +--------v--+  +--v----------+
   | ITCM | | icache    | | hii_dmem: 16  | | hii_xmem |  | register  |  | hii_err_unit|--> err_nmi_o
   |SECDED| | 2-way, 8K | | banks, SECDED,| | XPAGE,   |  | bus       |  | capture,    |--> reset_req_o
   +--^---+ +-----+-----+ | scrubber      | | 4 stores |  +-----------+  | watchdog    |
      |           |       +-------^-------+ +----+-----+                 +-------------+
      |     +-----v---------------|--------------v--+
      |     | hii_axi_master: refill, load, store   |--> m_axi (64-bit)
      |     +---------------------|-----------------+
   +--+---------------------------+--+
   | hii_sys_slave: s_axi (32-bit),  |  debug reaches the TCMs ahead of it
   | DMA into ITCM, DTCM, registers  |
   +---------------------------------+
```

## Status

Every unit of the plan is built and wired in `hii_dsp_top`: the shared package, the primitives
(RAM wrapper, SECDED, synchronizers, clock gate), the DTCM with its bank arbiter, write-back and
scrubber, the ITCM, the front end (fetch, BTB, alternate-path buffers, instruction queue), the
decoder, the address and data units, the program flow and hazard units, the error unit, the
system slave, the instruction cache, the AXI4 master, the external data unit, the MPU, the
interrupt controller and debug (TAP, clock crossing, run control, breakpoints, watchpoints,
counters). Programs run from the ITCM and from external memory through the cache and match the
instruction-set model after every packet. Loads and stores reach external devices through the
data window in program order. Interrupts nest by priority, `idle` stops the core clock, and an
interrupt entry does not wait behind an external load or a full write buffer. Debug halts,
steps and reaches every register and memory over JTAG.

SymbiYosys proves the bank arbiter, the DTCM's DMA and debug port, the repeat counters and the
interlocks at small sizes, and the same properties run as concurrent assertions in simulation.
What is still open is listed in `dv/known_issues.txt`, with the weaknesses of each unit and
test. `hii_dsp_top` misses the 64 MHz clock by 0.16 ns in the synthesis estimate, and meets it
after layout, routed with no violation (see `syn/README.rst`).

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
test bugs of `dv/mutants`. `make formal` runs the proofs of `dv/formal` and `make formal-sva` the
same properties as concurrent assertions in simulation; both are part of `make test`. CI runs
`bash .ci/run`, which calls `make lint elab test mutants`.
`make synth` synthesizes each unit at the IHP SG13G2 slow corner, `make pnr` lays out
`hii_dsp_top` with the stock OpenROAD flow and prints its slack, area and routing figures, and
`make coverage` writes line, branch and covergroup figures of the CI runs to
`build/coverage/report.txt`.
The netlist of the top is checked outside CI by `make equiv` (equivalence with the RTL),
`make gate-sim` (the top-level bench on the netlist) and `make x-start` (reset from unknown
flops and SRAM words, on the RTL and the netlist), described in `syn/README.rst`.

CI leaves out the longer runs, each a make target of its own: `make top-long` (200 random
programs of 800 packets), `make adc-long` (8 seeds of 64 ADC blocks), `make irq-random` (100
random programs with random interrupt lines), `make upset` (the full upset campaign, about 45
minutes on 4 cores), `make top-ends-long` (the top-level bench built with every parameter at its
small and at its large end), `make coverage` and `make pnr` (23 minutes on 4 cores). CI runs
their fixed-seed subsets: 20 random programs from the ITCM and 8 from external memory in
`test-top`, 8 in `test-irq-random`, `test-adc`, `test-upset`, `test-upset-double`,
`test-upset-reg` and `test-upset-cache`, and `test-top-small` and `test-top-large` at the
parameter ends. The tools each step uses are listed in `tools/README.rst`.

## Measured results

Figures marked "earlier RTL" were measured before the external data unit, MPU, interrupt
controller and debug were added and have not been run again since.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| conditional branch mispredict penalty, every target offset and length | at most 5 cycles | 5 cycles (48 mispredicts from the ITCM, 49 from resident cache lines) | `make test-penalty` |
| mispredict with a delayed alternate fill (branches back to back, DMA on the ITCM port) | at most 5 cycles | 5 cycles, the branch held in D 0 to 3 cycles | `make test-cycles` |
| 64-tap FIR over 256 samples, MACs per cycle in the loop | at least 1.9 | 1.939 (16,384 MACs in 8,449 cycles) | `make test-kernels` |
| FIR, radix-2 FFT and correlation against NumPy integer models | bit-exact | bit-exact | `make test-kernels` |
| 64-tap FIR over 256 samples at the parameter ends (small: ITCM 8 KB, DTCM 16 KB in 8 banks; large: ITCM 64 KB, DTCM 64 KB in 16 banks), MACs per cycle in the loop | at least 1.9 | 1.939 at both ends (16,384 MACs in 8,449 cycles), outputs bit-exact | `make test-top-small`, `make test-top-large` |
| programs, kernels and upsets on the top with every parameter at its small and at its large end | pass | 105 checks pass at each end; at the small end 111 of 223 directed programs do not fit and are left out | `make test-top-small`, `make test-top-large` |
| correlation of ADC blocks streamed through the slave, against NumPy | bit-exact | bit-exact, 8 seeds of 64 blocks (earlier RTL); 1 seed of 6 blocks on this RTL | `make adc-long`, `make test-adc` |
| `rpt 63` in two `rptb` levels, `rptb \|\| lda` then an access through the pointer, back-to-back MACs | no lost cycle | none lost | `make test-cycles` |
| a `bcc.nz` loop once the BTB predicts it | no lost cycle | none lost (the first three passes lose 6, 1 and 2) | `make test-cycles` |
| straight-line code from resident cache lines against the ITCM | same cycles | 28 and 28 cycles | `make test-top` (`cache_hit_rate`) |
| interrupt line to the handler's first packet in D, handler in the ITCM | at most 14 cycles | 10 cycles worst, from straight code, inside `rpt` in two `rptb` levels and on its last run, behind a store, a load of the same word and a register-window access, from idle and behind an external load | `make latency` |
| 10,000 single-bit TCM upsets during kernel and random runs left bit-exact | at least 99.9 % | 100 % (10,000 of 10,000), earlier RTL | `make upset` |
| double-bit TCM upsets detected | all | 1,000 of 1,000 read after the upset, 100 of 100 never read (scrubber), earlier RTL | `make upset` |
| register upsets detected | all | 1,000 of 1,000 register trials on seed 1 (campaign with `--register 1000`, before the `core_idle_o` register); the full `make upset` was not run on this RTL | `make upset` |
| single- and double-bit cache tag and data upsets | results bit-exact, every read upset counted | 90 of 90 in CI; 1,300 of 1,300 in a seed-3 run of 1,000 single and 300 double | `make test-upset-cache`, `make upset` |
| RTL line and branch coverage of the CI runs (Verilator points, rtl/ only; how they are counted is in the report) | 90 % once every unit runs at the top | lines 96.0 % (1,203 of 1,253), branches 96.7 % (1,847 of 1,910), every uncovered item with its reason (before the `core_idle_o` register) | `make coverage` |
| functional cover bins of the top-level runs | none set | 298 of 328 (90.9 %), every unhit bin with its reason | `make coverage` |
| interlocks, repeat counters and bank-arbiter progress proven at small sizes | proven | 18 runs pass: 9 proofs unbounded, 5 bounded at 10 to 40 cycles and 4 cover runs (table in `doc/test_plan.rst`); the seven DTCM runs took 135 s at most (`dmem_progress_ecc`), two at a time at a load average of 14 to 20 on 8 cores | `make formal` |
| `.ci/run` on a clean clone | at most 30 minutes once every unit runs at the top | 23 minutes on 8 cores (lint, elab, 50 tests, 47 mutant rows); its mutant stage could not find row 3, whose statement now has a twin, and the row was re-pointed and killed alone afterwards | `bash .ci/run` |
| core clock at the IHP SG13G2 slow corner, synthesis estimate | 64 MHz (15.625 ns) | met by every unit and `hii_core` (0.05 ns); missed by `hii_dsp_top` by 0.16 ns on the DTCM's forced-read path (known issue `timing-top-forced-read`); see `syn/README.rst` | `make synth` |
| core clock after layout, setup at the slow corner and hold at the fast corner, routed | 64 MHz, no negative slack, every net routed, no router DRC violation | setup 1.439 ns, hold 0.134 ns, 0 of 282,463 nets unrouted, 0 DRC violations, 0 antenna violations; shortest period 14.19 ns | `make pnr` |
| synthesized netlist of `hii_dsp_top` against its RTL | proven equal | equivalent (exit 0), with glitches, the `clk_i`/`tck_i` crossing and the RTL's x values left out of the proof; 17 units' own netlists equivalent as well | `make equiv` |
| synthesized netlist of `hii_dsp_top` under the top-level bench | passes one top-level test | kernels bit-exact, interrupt, DMA, random and JTAG programs pass (upset injection and coverage left out) | `make gate-sim` |
| synthesized netlist started from X leaves reset with every control output known | every control output known | control outputs, SRAM macro pins and the clock gate enable known; one reset flag of the DTCM's DMA read stage turns unknown (known issue `x-start-dmem-ext-stage`) | `make x-start` |
