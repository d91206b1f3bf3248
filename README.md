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

## Release 1.0

This is release 1.0 of the core complex, at its default parameters (ITCM 32 KB, DTCM 64 KB in
16 banks, an 8 KB cache and 32 interrupt lines) and tested at the parameter ends. It holds every
unit of the plan, wired in `hii_dsp_top`: the shared package and primitives (RAM wrapper,
SECDED, synchronizers, clock gate), the DTCM with its bank arbiter, write-back and scrubber, the
ITCM, the front end (fetch, BTB, alternate-path buffers, instruction queue), the decoder, the
address and data units, the program flow and hazard units, the error unit, the system slave,
the instruction cache, the AXI4 master, the external data unit, the MPU, the interrupt
controller and debug (TAP, clock crossing, run control, breakpoints, watchpoints, counters).

Programs run from the ITCM and from external memory through the cache and match the
instruction-set model after every packet. Loads and stores reach external devices through the
data window in program order. Interrupts nest by priority, and a `reti` ends the newest entry,
so an exception inside an interrupt handler does not lower the running level. `idle` stops the
core clock. Every array has SECDED or parity, every register file and configuration register has
parity with a continuous check, and an upset is corrected, refetched or reported with a precise
exception. Debug halts, steps and reaches every register and memory over JTAG.

SymbiYosys proves the bank arbiter, the DTCM's DMA and debug port, the repeat counters, the
restores of the repeat state on faults, mispredicts, interrupt takes and returns, and the
interlocks at small sizes, and the same properties run as concurrent assertions in simulation.
The top meets 64 MHz at the IHP SG13G2 slow corner after layout, with no hold violation at
either corner and no router DRC violation. Its synthesized netlist is checked against the RTL,
run under the top-level bench and started from unknown values (see `syn/README.rst`).

### Since release 1.0

- A `ccall` that falls through costs no cycle and never faults on the frame it does not push.
  Its frame faults and MPU denial are taken in R, only when it is taken.
- A `bcc` to the next packet costs no cycle, taken or not. A `bcc` without a BTB entry that D
  predicts taken costs 1 cycle when the queue still holds its target, because a redirect from D
  now searches the queue.
- The DMA and debug port of the DTCM is a unit of its own (`hii_dmem_dma`), proven equal to the
  unit it was split from.
- The cluster build (top parameter `CORES = 2`) runs two cores on one DTCM. `hii_tile` holds
  a core with its private units (ITCM, cache, external data unit, MPU, interrupt controller,
  error unit and debug run control), and the top shares the rest: the DTCM with a set of core
  ports per core and an order between the cores, the AXI master (IDs by core, round robin per
  channel), the system slave (core 1's ITCM and register window), the TAP (DEBUG1 at 0x09, a
  halt group) and the cluster registers (CORE_ID, two doorbells, eight semaphores). Per-core
  ports become vectors of the same names. The default build keeps its ports and behaviour.
  The two-core bench checks each core against its own instruction-set model, with a shared
  DTCM reference that allows exactly what the ordering rules allow. Not done yet: the 2-cycle
  bound on a core's wait for the other core (7 cycles measured, known issue
  `dmem-cluster-wait`), the FIR rate and the interrupt latency of both cores at once, top-level
  tests of error routing, of DMA into core 1 and of the halt group on real cores, and the
  cluster build's layout.
- The top-level bench is built once per parameter set, its generated code compiles on every
  core, objects are cached by content, and CI runs coverage with its thresholds in one schedule
  with the tests. The restore proofs are split by the cycle of their checks.
- A stage that waits holds only the full stages behind it, and the packet behind the first
  empty stage moves on into it. An interrupt take flushes the packets in D, AD and AC1 and
  restores their state as a mispredict in front of AC2 would, so the entry and the handler's
  first packets pass the older packets that wait in AC2 to W. The latency stays within 11 cycles
  while W holds in 85 % of the cycles.

- Every register-window access of a packet reaches its own register: AC1 makes up to three
  window reads, one a cycle, and W commits both window stores, so call and return frames on the
  register window and MACs on window words work. The trace names each register once.
- A kept answer of a flushed external load is given only to the replay of its packet after the
  matching `reti`, at the same entry depth and XPAGE, wherever that read stands among the
  packet's external reads, and any other load goes to the bus. An
  interrupt is taken at a packet that waits for an external load also after it read the
  register window.
- In the cluster build a semaphore or doorbell store waits for the write response of an
  external store of its own packet, and 32-bit core accesses to the unit registers work.
- The RAM wrappers close the macro enables with an early copy of the reset, and the rest of the
  clk_i domain takes rst_ni at the next clock edge, so an asynchronous rst_ni writes no word that
  no request named. A structural check of the RTL and the netlist keeps that order. The debug registers enter and leave reset in step with clk_i, and
  a debug register write lands whole or not at all. The JTAG port constraints time TMS and TDI
  from the falling edge of TCK and TDO from the rising edge.
- Fetch cancels cache words that nothing uses, and the cache words that hold up an alternate fill
  while they wait for a refill, fetching the sequential ones again after the fill, so a mispredict
  between resident lines never waits for a refill. The cache answers lookups beside every phase of
  a refill, writes the line in free cycles and answers the line's words from the refill's data.
  A kept alternate fill keeps its BTB marks, and a change of the BTB's prediction for a branch in
  it ends the keep. After a restart the predicted path takes a fetch cycle that a fill can spare.
  A mispredict takes a whole alternate buffer before an incomplete queue copy, an incomplete
  alternate fill is kept for reuse, and a branch loop is kept once its target word has arrived.
- An uncorrectable ITCM word is counted and captured only for the packet that uses it, and that
  packet waits in W until the event is in the error unit.

The layout of this RTL meets 64 MHz at the IHP SG13G2 slow corner with 0.148 ns to spare, with
no hold violation at either corner and no router DRC violation (`make pnr`). The netlist checks
on this RTL are given in the table.

What is still open is listed in `dv/known_issues.txt`, a line and a reason each. It includes
an interrupt take that keeps an AC1 packet whose DTCM read has started while an older packet
in AC2 or R reads the DTCM (`take-ac1-dtcm-kept`), a `bcc` that D predicts taken without a BTB
entry whose target is fetched, which costs 3, 6 or 8 cycles, the mutants that survive, and the
limits of each test and proof. A call or return frame on the register window reaches every
register it names, as two accesses of one packet do.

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
lint. `make elab` elaborates the top at its parameter ends, with one core and with two.
`make test-top-cluster` (part of `make test`) runs the programs of the cluster build on two
cores, and `make synth-cluster` synthesizes that build. `make mutants` runs the deliberate
test bugs of `dv/mutants`. `make formal` runs the proofs of `dv/formal` and `make formal-sva` the
same properties as concurrent assertions in simulation; both are part of `make test`.
`make formal-planted` checks that the split restore proofs still fail on planted faults.
`make coverage` writes line, branch and covergroup figures of the CI runs to
`build/coverage/report.txt` and fails below 90 % of the lines or branches, or on an uncovered
item without its reason in `dv/coverage/unreached.txt`. CI runs `bash .ci/run`, which runs
`make lint elab` beside `make ci` (the tests of `make test` and the runs of `make coverage` in
one schedule, then the coverage report), and then `make mutants`.
`make synth` synthesizes each unit at the IHP SG13G2 slow corner, and `make pnr` lays out
`hii_dsp_top` with the stock OpenROAD flow and prints its slack, area and routing figures.
The netlist of the top is checked outside CI by `make equiv` (equivalence with the RTL, and
`make equiv-routed` for the routed netlist),
`make gate-sim` (the top-level bench on the netlist) and `make x-start` (reset from unknown
flops and SRAM words, on the RTL and the netlist), described in `syn/README.rst`.

CI leaves out the longer runs, each a make target of its own: `make top-long` (200 random
programs of 800 packets), `make adc-long` (8 seeds of 64 ADC blocks), `make irq-random` (100
random programs with random interrupt lines), `make upset` (the full upset campaign of 14,600
trials, 86 minutes with 6 processes on a shared machine), `make top-ends-long` (the top-level
bench built with every parameter at its small and at its large end), `make jtag-seeds` (every
JTAG program at bench seeds 1 to 10) and `make pnr` (23 minutes on 4 cores). CI runs
their fixed-seed subsets: 20 random programs from the ITCM and 8 from external memory in
`test-top`, 8 in `test-irq-random`, `test-adc`, `test-upset`, `test-upset-double`,
`test-upset-reg` and `test-upset-cache`, and `test-top-small` and `test-top-large` at the
parameter ends. The tools each step uses are listed in `tools/README.rst`.

## Measured results

Every figure below names the make target that measured it. "Release RTL" marks a run on the RTL
of this release (a build that differs from it at most in assertions and testbench checks). The
long runs (`make upset`, `make top-long`, `make coverage`, `make equiv` and the gate-level
runs) were made on the release RTL with the testbench as it stood then; later bench changes
added test cases and mended one model rule, and those cases run in `make test`. The upset
campaign ran with the register draw that keeps each register upset 64 cycles before the end of
its run, and without the three directed register cases that `test-upset-reg` runs.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| conditional branch mispredict penalty, every target offset and length | at most 5 cycles | 5 cycles worst in the ITCM and from resident cache lines, also while the cache refills a line that neither path needs, at every phase of that refill (306 resident mispredicts in the penalty programs, 9 to 14 cycles before the fetch and cache mends); missed by a mispredicted loop exit whose next packet is a `ret`: 6 cycles (known issue `cycles/bcc_exit_ret`, `make test-cycles`); a mispredict into a missing cache line costs 5 to 29 cycles and is printed, not bounded | `make test-penalty` |
| mispredict with a delayed alternate fill (branches back to back, DMA on the ITCM port) | at most 5 cycles | 5 cycles | `make test-cycles` |
| 64-tap FIR over 256 samples, MACs per cycle in the loop | at least 1.9 | 1.939 (16,384 MACs in 8,449 cycles), this RTL and release RTL | `make test-kernels` |
| FIR, radix-2 FFT and correlation against NumPy integer models | bit-exact | bit-exact, release RTL | `make test-kernels` |
| the FIR at the parameter ends (small: ITCM 8 KB, DTCM 16 KB in 8 banks, cache 4 KB, 8 lines; large: ITCM 64 KB, DTCM 64 KB in 16 banks, cache 16 KB, 64 lines) | at least 1.9 | 1.939 at both ends, outputs bit-exact | `make test-top-small`, `make test-top-large` |
| programs, kernels and upsets at each parameter end | pass | 105 checks pass at each end; at the small end the directed programs that do not fit its TCMs are left out by rule | `make test-top-small`, `make test-top-large` |
| correlation of ADC blocks streamed through the slave, against NumPy | bit-exact | bit-exact, 8 seeds of 64 blocks, release RTL | `make adc-long` |
| random programs against the model, 200 from the ITCM and 100 from external memory, 800 packets each, with every directed program | pass | 528 of 528, release RTL (`xmem_call_frame` as its then known issue of the model, since mended) | `make top-long` |
| random programs with random interrupt lines against the model | pass | 100 of 100, this RTL and release RTL | `make irq-random` |
| `rpt 63` in two `rptb` levels, `rptb \|\| lda` then an access through the pointer, back-to-back MACs | no lost cycle | none lost | `make test-cycles` |
| a `bcc.nz` loop once the BTB predicts it | no lost cycle | none lost up to the second packet at the target of every branch of `bcc_nested`, `bcc_nests` (1,185 trained passes), `bcc_nests_ext`, `bcc_deep_outer`, `bcc_nest_marks` and `bcc_nest_fills`; missed in the sweeps of 64 two- and three-level nests: 30 of 3,016 and 72 of 7,586 trained passes lose 4 cycles at the second packet, and straight code behind trained branches loses cycles in most nests (1,903 and 6,089 cycles), because a branch that dispatches within a few packets of a restart has its alternate fill take three of the four fetch cycles up to its resolution and because three exit fills share two buffers; after two attempts listed as `cycles/bcc_sweep*`, `cycles/bcc_nest3_408_*` and `cycles/bcc_nest2_408` (one pass of 46, a pass D predicts before R has written the BTB entry); first taken passes behind a fall-through, for which the instruction set gives no rule, are listed as `cycles/bcc_reentry*` | `make test-cycles` |
| a `bcc` to the next packet, taken or not | no lost cycle | none lost | `make test-cycles` |
| a `ccall` that falls through, in a loop | no lost cycle | none lost (5 cycles on every pass in release 1.0) | `make test-cycles` |
| a `bcc` without a BTB entry that D predicts taken (backward) | below the mispredict penalty of 5 cycles | 1 cycle when the queue still holds its target (`bcc_back_queued`, first pass of `bcc_loop`, 6 in release 1.0); 3, 6 or 8 cycles when the target is fetched (6 in `bcc_back_fetched`), missed after two attempts and listed as `perf-static-taken` | `make test-cycles` |
| interrupt line to the dispatch of the handler's first packet from D, handler in the ITCM | at most 14 cycles | this RTL: 10 cycles worst, from straight code in external memory with the cache enabled or disabled; 9 cycles from straight code in the ITCM, inside `rpt` in two `rptb` levels and on its last run, behind a register-window access, from idle, behind an external load and behind a pair that read the register window and waits for an external load; while W holds, 9 cycles with W held in 55 % of the cycles from line to handler (two stores per packet on one bank against DMA writes) and 11 cycles with W held in 85 % (the same with the DTCM's forced-cycle flag raised by the bench three cycles of every four, in place of a second core's stores); RTL before the hold and take change, with the same cases: 9 cycles worst without W holds (10 as the trace measured it then), 11 with W held in 52 % and 20 with W held in 84 % | `make test-latency` |
| two cores at the top, each against its own instruction-set model over a shared DTCM reference: kernels on separate and on shared banks, message passing, store then load, semaphores, doorbells, DR-11, DR-12 and DR-14 | pass | 68 of 68 program runs (17 programs at seeds 1 to 4), and 42 top-level programs and 4 random programs with core 1 held | `make test-top-cluster` |
| wait of a core read or store on the other core, DMA and debug idle | at most 2 cycles, proven | missed: reads wait up to 7 cycles and stores up to 6 (seeds 1 to 7), and the 2-cycle proofs fail; 32-bit accesses never get half of their banks (proven), DMA and debug within 8 cycles (proven to depth 24); a second order measured 3 cycles but its proofs did not finish and it was not taken (known issue `dmem-cluster-wait`) | `make test-dmem-dual-bound`, `make formal` |
| semaphores | never owned by two cores, a flushed take leaves it free, proven | proven (unbounded), and the same properties pass as concurrent assertions in simulation | `make formal`, `make formal-sva` |
| both cores running the 64-tap FIR at once on separate banks | at least 1.9 MACs per cycle each | not measured yet (`kernels_separate` runs a 16-tap FIR on both cores and checks its outputs only) | none yet |
| interrupt latency of each core, and of both, while both store twice per packet into one bank | at most 14 cycles | not measured on two cores yet; one core with the second core's stores stood in for by the bench: 11 cycles with W held in 85 % of the cycles | `make test-latency` |
| 10,000 single-bit TCM upsets during kernel and random runs left bit-exact | at least 99.9 % | 100 % (10,000 of 10,000), release RTL | `make upset` |
| double-bit TCM upsets detected | all | 1,000 of 1,000 read after the upset and 100 of 100 never read (found by the scrubber), release RTL | `make upset`, `make test-upset-double` |
| register and configuration register upsets detected | all | 1,000 of 1,000, release RTL, with the MPU regions, ICFG, XPAGE, ICCTRL, watchdog, scrub and debug setup among the flipped bits (180 of them reported as configuration events) | `make upset`, `make test-upset-reg` |
| single- and double-bit cache tag and data upsets | results bit-exact, every read upset counted | 2,000 of 2,000 single-bit and 500 of 500 double-bit, release RTL; 65 data upsets read in programs where the bench cannot tell a hit are not checked for their event | `make upset`, `make test-upset-cache` |
| RTL line and branch coverage of the CI runs | 90 %, every uncovered item with its reason | this RTL: lines 96.2 % (1,464 of 1,522), branches 96.6 % (2,159 of 2,236), functional bins 89.3 % (293 of 328); every uncovered item has its reason in `dv/coverage/unreached.txt`; the two-core top-level bench is not a coverage run | `make coverage`, `make ci` |
| interlocks, repeat counters, repeat-state restores and bank-arbiter progress proven at small sizes | proven, each proof within five minutes | 29 runs pass (table in `doc/test_plan.rst`); the restores on faults, mispredicts, entries and returns are bounded at 13 to 16 cycles, and those on faults, entries and returns are split by check cycle; in the CI rehearsal (four at a time, load average about 12) the longest took 155 s (`dmem_progress_ecc`) and every restore part at most 86 s; `dmem_progress_ecc` took 324 s at a load average of 8 to 15 elsewhere (known issue `weak-formal-dmem-ecc-time`); `make formal-planted` fails every split proof on a planted fault; on this RTL the proofs that the hold and take change touches (`hazard`, `hazard_covers`, `repeat_pfu`, every restore proof and `restore_covers`) were run again and pass, and `make formal-planted` fails every split proof and `restore_mispredict` (a mispredict that drops the repeat-state changes of a packet that W holds) on its planted faults | `make formal`, `make formal-planted` |
| deliberate test bugs (mutants) | every survivor killed, proven equal or waived (at most two) | 130 rows on this RTL: 121 killed; 60, 72 and 91 proven equal on earlier RTL (72 run again on the RTL before the reset order, replay, cache and fetch mends), 50 waived as not visible in simulation, 82, 127 and 143 equal by reading (127 and 143 with one step proven), and 123 and 126 survive as missing tests (listed in `dv/known_issues.txt`), so the target is missed; the logic those mends added has no rows of its own | `make mutants` |
| `.ci/run` on a clean clone | at most 30 minutes once every unit runs at the top | this RTL: passed in 52 minutes on 8 cores with an empty HOME and an empty compiler cache: lint and elaboration beside `make ci` (73 tests and 57 coverage runs, 129 passed, 2 known) in 25 minutes, then the mutants in 27 minutes (121 killed, 9 known survivors; the longest rows 650 to 657 s, row 143 among them as it rebuilds the two-core bench); the rehearsal before it, stopped in its mutants, had failed the coverage report on two items of the new rewind that had no reason, since given; the half-hour aim is missed (known issue `ci-time-cluster`) | `bash .ci/run` |
| core clock at the IHP SG13G2 slow corner, synthesis estimate | 64 MHz (15.625 ns) | this RTL: the default top meets by 0.21 ns (227,886 cells, the netlist that was laid out, latest path in the core from the packet register into the retirement trace); the cluster build was not synthesized on this RTL; the estimate of one RTL moves by up to 0.7 ns between runs (known issue `timing-top-estimate-margin`); release RTL: the top met by 0.02 ns and every unit but `hii_core` alone, which misses on a port-to-port path that the unit build gives 40 % of the period (known issue `timing-core-unit-idle`) | `make synth-hii_dsp_top`, `make synth` |
| core clock after layout, setup at the slow corner and hold at the fast corner, routed | 64 MHz, no negative slack, every net routed, no router DRC violation | this RTL: met, setup 0.148 ns at the slow corner and 1.648 ns at the fast one, hold 0.155 ns at the fast corner and 0.204 ns at the slow one, 0 of 281,319 nets unrouted, 0 DRC and 0 antenna violations, 280,192 cells, shortest period 15.48 ns, the JTAG ports on the TCK edges the host uses with 18.87 ns of slack at `tdo_o`, 13 minutes on 5 cores with setup repair aimed 0.5 ns above the clock (the first layout of this RTL, repaired to the clock itself, missed by 0.378 ns after detailed routing on a data-unit X-stage path that met by 0.37 ns after global route); the latest path runs from the data unit's X/W register into the alternate buffers of fetch; the reset order check passes on the routed netlist (66 SRAM enable pins on the early reset, 14,691 reset pins on the late one, with six delay cells of hold repair among the gates); release RTL: setup 0.381 ns, hold 0.159 ns, shortest period 15.24 ns | `make pnr`, `make reset-order-netlist` |
| synthesized netlist of `hii_dsp_top` against its RTL | proven equal | this RTL: equivalent, exit 0, on the netlist that was laid out (222 seconds on three threads, 6,527 compare points), with glitches, the `clk_i`/`tck_i` crossing and the RTL's x values left out of the proof; release RTL: equivalent (30 minutes on two threads) with the same limits | `make equiv` |
| routed netlist of `hii_dsp_top` against its RTL | proven equal | this RTL: equivalent, in two steps: the routed netlist against the synthesized one, register by register (21 seconds, 20,549 registers paired), then that netlist against the RTL as `make equiv` does, with the same limits; release RTL: the same (38 minutes) | `make equiv-routed`, after `make pnr` |
| synthesized and routed netlists under the top-level bench | passes as the RTL does | this RTL, synthesized and routed netlists of the layout above: kernels bit-exact (FIR 1.939), `irq_nest_priority`, `irq_idle_enter`, `dma_read`, `dma_itcm`, `load_store`, three random programs from the ITCM and one from external memory, `jtag_reset` and `jtag_dma` pass on both; release RTL: the same (upset injection and coverage left out) | `make gate-sim`, for the routed netlist with `NETLIST_SYNTH=0 GATE_NETLIST=...` |
| every JTAG program at bench seeds 1 to 10 (TCK period and phase, host timing against reset) | pass | 130 of 130 on the release RTL (45 minutes with 2 jobs on a shared machine) | `make jtag-seeds` |
| reset from unknown flops and SRAM words, RTL and synthesized netlist | every control output known | both pass on this RTL (the netlist that was laid out) and on the release RTL: ports, SRAM macro pins, clock gate enables and, in the netlist, every reset flop known | `make x-start` |
