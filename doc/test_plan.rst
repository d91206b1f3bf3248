Test plan
=========

Every test is self-checking. Top-level tests run programs on ``hii_dsp_top`` and compare each
retired packet with the instruction-set model (``dv/model``). Unit tests compare a unit with a
small reference written from the specification. The make target of each test is given, and
``make test`` runs them all. The state column says what runs today: "runs" means the test is in
``make test`` and passes, "known" that it is in ``make test`` and listed in
``dv/known_issues.txt``, and "planned" that it is not written yet because its unit is not built.

Unit tests
----------

==================================== ===================== ====================================== ========
Test                                 Target                Checks                                 State
==================================== ===================== ====================================== ========
SECDED, every width                  test-secded           every single and double error of       runs
                                                           widths 12, 13, 14, 16 and 32
RAM wrapper                          test-sram,            read, write, hold, bit flips, the      runs
                                     test-sram-macro       macro mapping on the PDK models
synchronizers and clock gate         test-sync,            latency, reset assertion order and     runs
                                     test-clock-gate       release, short reset pulses, gating
reset order of the top               elab-reset,           no reset pin on the early resets,      runs
                                     reset-order-netlist   every SRAM enable gated by them, none
                                                           by the domain reset
DTCM                                 test-dmem,            banks, arbitration, ECC write-back,    runs
                                     test-dmem-small       DMA ordering, scrubber, scrub setup
                                                           parity (reset rate, no step)
DTCM, two cores                      test-dmem-dual,       both cores as pipelines with holds,    runs
                                     test-dmem-dual-small  memory RAW waits, stalls and flushes,
                                                           DMA, debug, upsets and the scrubber:
                                                           every read matches the memory of one
                                                           cycle in AC1 (both words of a 32-bit
                                                           read), every bank write has a writer,
                                                           both words of a 32-bit store land in
                                                           one cycle, core 1's errors reach its
                                                           own event port, DMA waits at most 8
                                                           cycles, core 1's register write stands
DTCM, two cores, wait bound          test-dmem-dual-bound  the same with the 2-cycle bound on the known
                                                           cycles a read or store loses to the
                                                           other core
DTCM holds, two cores                test-dmem-holds       no combinational path from one core's  runs
                                                           request ports into the other core's
                                                           AC1 or W hold (yosys, flops cut)
ITCM                                 test-itcm,            fetch, ECC, partial DMA writes         runs
                                     test-itcm-small
TCM writes cut by rst_ni             test-dmem-reset,      rst_ni falls between edges in the      runs
                                     test-itcm-reset       cycle of a core store or DMA write,
                                                           the address and data move to cleared
                                                           values an edge before the valid bit
                                                           drops, and no word but the named one
                                                           changes
TCM and cache writes cut by rst_ni,  test-reset-race       rst_ni falls 0.1 to 2.9 ns before      known
macro build                                                200 clk_i edges while the core
                                                           stores, DMA writes both TCMs and the
                                                           cache refills, on macro models whose
                                                           enables arrive 3 ns late. No word of
                                                           any macro changes but the one written
                                                           at the edge, and the slave's ready
                                                           and the master's valid signals are
                                                           low from the fall of rst_ni
front end                            test-fe               queue, BTB, alternate buffers, loops   runs
decoder                              test-decode           every opcode, illegal pairs            runs
address generation                   test-agu              every mode, circular, bit-reversed     runs
data computation                     test-du               MAC, ALU, shifter, modes, parity       runs
core bring-up                        test-core             trace records, idle and wake, two      runs
                                                           entries, a parity fault in each
                                                           stage that checks one with its error
                                                           event, both slot-14 fallbacks, NMI
                                                           entries whatever INTM is, an upset
                                                           of the committed reta replaced by
                                                           a window store
core cluster hooks                   test-core-cluster     the same with CLUSTER set, and a       runs
                                                           semaphore read that waits in AC1 for
                                                           a posted store's response, the
                                                           doorbell store, and the commit and
                                                           cancel outputs of register reads
                                                           (one cancelled by a parity fault)
cluster registers                    test-cluster,         CORE_ID, DBELL and SEM through every   runs
                                     test-cluster-cores1   core and bus port, pairs, takes that
                                                           commit and takes that are flushed,
                                                           same-cycle takes, releases and
                                                           writes, slave and debug reads without
                                                           effect, upsets of every stored bit
                                                           with their events, random traffic of
                                                           both cores against a model
error unit                           test-err,             capture, overflow, every counter,      runs
                                     test-err-banks8       watchdog, NMI request and acknowledge,
                                                           reset in traffic, watchdog setup
                                                           parity (forced count, reload 1),
                                                           every configuration source,
                                                           against a model in the bench
system slave                         test-slave,           random bursts of every type and size,  runs
                                     test-slave-small      strobes, both channels at once,
                                                           backpressure, ITCM fetch contention,
                                                           withheld register bus, bit flips,
                                                           resets in bursts
system slave map                     test-slave-map,       both cores' ITCMs and register         runs
                                     test-slave-cluster    windows and the shared DTCM on port
                                                           models, bursts across the edges,
                                                           core 1's ranges answering DECERR at
                                                           CORES = 1, reads of one core beside
                                                           writes to the other
instruction cache                    test-icache,          hits, misses, line-crossing runs,      runs
                                     test-icache-4k,       isync, lock, disable, refill errors,
                                     test-icache-16k       tag and data flips, hit throughput,
                                                           reset in a refill, ICCTRL parity
AXI master                           test-axi              three sources, IDs, errors, posted     runs
                                                           store errors, backpressure
AXI master, two tiles                test-axi-cluster      both tiles' sources, IDs {core,        runs
                                                           source}, routing of R and B by ID,
                                                           errors and store events per tile,
                                                           loads past the other tile's
                                                           unanswered store, at most one grant
                                                           of the other tile while a tile waits
                                                           for AR or AW
external data unit                   test-xmem             XPAGE, posted stores in order with     runs
                                                           one response each, loads behind
                                                           stores, kept answers for replays,
                                                           error responses, reset in a drain,
                                                           loads refused while XPAGE is bad,
                                                           loads held by the master behind
                                                           refills
MPU                                  test-mpu              registers, user writes, the region     runs
                                                           rule against a reference on random
                                                           maps, edges, overlaps, both spaces
interrupt controller                 test-intc,            level and edge lines, priorities,      runs
                                     test-intc-lines8,     nesting, lines that drop, write-1-
                                     test-intc-lines64     clear races, the NMI over every line,
                                                           releases by the entry kind of each
                                                           return, exception returns inside a
                                                           line's handler
doorbell line                        test-intc-doorbell,   the same with the doorbell line,       runs
                                     test-intc-doorbell64  slot 80 after every line of its
                                                           priority, DBCFG and DBPEND, its
                                                           write-1-clear and acknowledge races,
                                                           DBCFG parity
interrupt entry at the top           test-intc-top,        random takes from straight code and    runs
                                     test-intc-xmem        from nested repeats with the worst
                                                           latency, takes that drop a started
                                                           AC1 read, idle with the clock stopped;
                                                           takes at packets waiting for
                                                           external loads or buffer space, each
                                                           load read once
debug run control                    test-run              halt-on-reset, steps through nested    runs
                                                           repeats with every register read over
                                                           JTAG against the model, register
                                                           writes, breakpoints, watchpoints
JTAG TAP                             test-jtag             every state transition, IR capture,    runs
                                                           IDCODE after both resets, BYPASS, TDO
                                                           on the falling edge, output enable
JTAG TAP, two cores                  test-jtag-cluster     0x09 selects core 1's command          runs
                                                           register: its capture and its update
                                                           only, DEBUG still core 0, IDCODE after
                                                           Test-Logic-Reset
debug path                           test-dbg,             memory commands through TAP, crossing  runs
                                     test-dbg-mem          and debug unit at TCK periods that are
                                                           no multiple of the core clock's,
                                                           status codes, trst_ni and rst_ni alone
                                                           in a command, counters, debug-first
                                                           arbitration on the real ITCM and DTCM,
                                                           debug register parity (no match, both
                                                           parts, rst_ni, trst_ni)
debug registers across resets        test-dbg-trst         trst_ni pulses between clk_i edges     runs
                                                           while the core runs: registers, parity
                                                           bits and enables change only at an
                                                           edge, no parity event; rst_ni in the
                                                           cycle of a register write leaves the
                                                           old or the new value (a split write
                                                           cannot be shown at zero delay)
debug of two cores                   test-dbg-cluster      one TAP and crossing with two debug    runs
                                                           units: commands reach their own core,
                                                           each register keeps its own result,
                                                           a command for the other core is
                                                           dropped while one is busy, rst_ni in
                                                           core 1's command, the halt
                                                           group by breakpoint, command and step,
                                                           the follower's halt request within 2
                                                           cycles, resumes per core
instruction-set model                test-iss              hand-worked cases from the spec,       runs
                                                           entry kinds in cfct, the P byte of
                                                           illegal instructions, MPU regions and
                                                           XPAGE with bad parity
shared DTCM and cluster register     test-share            read windows of stores, a 32-bit read  runs
reference of the cluster bench                             never half of a store, program order
                                                           of reads, two stores in one cycle,
                                                           semaphore owners, doorbell edges
assembler                            test-asm              every opcode and field class           runs
==================================== ===================== ====================================== ========

Top-level tests
---------------

``make test-top`` assembles and runs every program in ``dv/tests/cases/top``, 20 random programs of
300 packets and 8 more whose code and subroutine run from 0x100000 through the cache, and
compares every retired packet and the final DTCM with the instruction-set model. Their list and
what each covers is in ``dv/tests/cases/top/README.rst``. They cover every instruction group,
addressing mode, status mode, pairing rule (legal and illegal), interlock class of design review
DR-5, bank conflicts, branches, calls, nested repeats and the mispredict cases of DR-1 and DR-3.
Every fourth random program also programs a random MPU map, and about one absolute address in 16
goes to the external data window. In supervisor code, every 25th packet at the top level is
followed by a packet that writes one register twice and a packet that reads it at once: a move
beside a register-window store or two window stores to an accumulator half, t2, t3, trn0 or
trn1, or a 16- or 32-bit load into the pointer that it steps. These draw no random number, so
every other draw of a seed is as before, though the code behind them moves.

The ``xmem_*`` programs run loads and stores through the external data window against device
models on the AXI master port (a START/RESULT pair that must see a RESULT read only after the
START write's response, and two FIFOs popped once per executed load) and a monitor of the bus
order. The ``mpu_*`` programs cover region edges, overlaps, both spaces and modes, a pair whose
second instruction faults after the first moved a pointer, and the MPU registers. The ``irq_*``
programs run with an interrupt source model on ``irq_i`` and an entry checker that follows the
controller's registers, the running priority and INTM, and accepts each entry only when the
specification allows it. The checker releases the running level or the NMI at a ``reti`` by the
entry kind that the model keeps in cfct, so ``irq_exception_in_handler`` and
``irq_nmi_exception`` fail when the return from a trap, an illegal pair or an MPU fault inside a
line or NMI handler lets a lower line in. ``make test-irq-random`` runs random programs with
random lines.

``make latency`` measures the interrupt latency from an ``irq_i`` edge to the dispatch of the
handler's first packet from D, which a monitor of the core prints, from straight code, inside
``rpt`` in two ``rptb`` levels and on its last run, behind a store, a load of the same word and a
register-window access, from ``idle``, behind an external load, behind a pair that read XPAGE and
waits for an external load (``xmem_window``) and while W holds, and fails above 14 cycles. The trace
gives an upper bound and the fetch of the vector a lower bound of each figure. In ``whold`` every
packet stores twice into one bank, so each spends two cycles in W, and DMA writes into the same
banks take forced cycles from W. ``whold_reads`` adds a DTCM read to every packet, so that AC1, AC2
and R read while W holds. These two cases print the share of cycles from the line to the handler in
which W held its packet. ``whold_forced`` and ``whold_reads_forced`` run the same programs without
DMA, while the bench raises the DTCM's forced-cycle flag three cycles of every four, so that W
writes nothing and holds in those cycles as it does when a second core stores into the same bank.
``xcode`` and ``xcode_uncached`` run straight code from external memory, with the cache enabled and
disabled, with refills answered 20 to 40 cycles after the request, and raise the line at 36 moments,
so that the entry's redirect to the ITCM meets refills in flight.

``make test-jtag-top`` drives the JTAG pins from a host model with a TCK period that is no
multiple of the core clock: IDCODE and BYPASS, memory reads and writes while a program runs
with the model following each write, an MPU map written over JTAG and then used by supervisor
and user code, debug against slave bursts on one bank, both resets alone in a command, and
random programs halted and stepped with every register read over JTAG. Its programs are listed
in ``dv/tests/cases/jtag/README.rst``. They also cover interrupt lines raised while the core is
halted and during steps, steps of faulting and trapping packets, breakpoints on the wrong paths
of mispredicted branches and behind a fault, debug reads of uncorrectable DTCM and ITCM words
with the error unit's capture, counters and NMI, DMA beats into the ITCM against fetch, debug
and merges, and fetch bus and cache code errors in the error unit.

Each JTAG program runs in ``make test-jtag-top`` at one bench seed, derived from its name.
``make jtag-seeds`` runs every JTAG program at bench seeds 1 to 10 (``JTAG_SEED_LAST``), which
vary the TCK period, its phase against the core clock and the host's timing against both
resets. It is not part of ``make test``, because its 130 runs take about 45 minutes two at a
time.

The ``dma_*`` programs run with a DMA host model on the AXI4 slave port, random valid gaps and
backpressure, an AXI4 protocol checker on the port, and a reference of the slave written from
the specification that checks every response and read beat. A DMA write to the DTCM is
pending in the bench from its W beat until 128 cycles after its write response, when the model
takes it. A packet that retires meanwhile is checked against the model without the pending
writes, then with the oldest one, two and more beats applied, and the first match is kept, so
a core read of a word that DMA writes in that cycle may see the old or the new word and
nothing else. ITCM and MPU register writes reach the model at their write response, and DMA
reads accept every value the model held for the word between the read request and the data.
``dma_mpu`` writes two MPU maps by DMA and runs code that each map denies or allows.

The ``cache_*`` programs run code at 0x100000 through the instruction cache and the AXI
master. An AXI memory model answers on the master port, with random latency and backpressure
by seed and SLVERR on a range that the program names, and an AXI4 protocol checker watches the
port. They cover runs and loops with the cache on and off, calls across the ITCM boundary, a
kernel kept in the locked way, new code after ``isync``, a straddling target with a bus error on
its second line (slot 7 only when taken) and hit throughput, which must equal the ITCM's.

Design review case R2-5 runs at the top as ``cache_reset_stale``. A routine runs from resident
lines, the bench rewrites it in the AXI memory model and in the model and asserts rst_ni, and
after reset the new version must run. ``cache_reset_refill`` asserts rst_ni between the two
beats of a refill and ``cache_reset_refill_end`` as the line is installed, both with the
routine rewritten at that moment. ``cache_reset_boot`` boots from 0x100000 with the cache
disabled, so the first fetch after reset is a refill during the sweep, followed by an external
load and an external store, and repeats R2-5 with a second boot from external memory. The
first packet after reset as an external load behind posted stores cut off by rst_ni is
``xmem_reset_drain``.

``make test-reset-race`` builds the top with the RAM wrappers on the PDK's macro cells and
replaces those cells with behavioural models of their own (``dv/tb/sram_macro_model.sv``). A model
takes address, data and mask at the rising edge of A_CLK but its enables through a transport delay
(``RESET_RACE_DELAY_PS``, 3000 by default), as if the enable path were the slowest path to the
macro. Beside the array it keeps a shadow that takes each write with all of its pins as they stood
one enable delay before the edge, which is the write that was presented before rst_ni fell. The
program ``dv/tests/cases/reset_race/reset_race.s`` stores into the DTCM in every packet and runs
from three external blocks on the same cache sets, so that the cache refills all the time, and
two DMA workers write random bursts into the ITCM and the DTCM. The bench asserts rst_ni 200 times,
300 to 1000 cycles after the last release and every fourth time 10 to 310 cycles after it, so
that some resets fall in the cache sweep. Each time rst_ni falls before a rising edge of clk_i by
a random lead from 0.1 ns to 0.1 ns less than the enable delay. The bench holds rst_ni for 1 to 5
cycles, compares every row of every macro with its shadow and releases it. A row that differs
fails the reset and is printed with the cycle of its write, the macro and the row, then given back
its expected value. A presented write at the reset edge may be made or lost as a whole. The run
also fails unless each of the DTCM, the ITCM and the cache had at least 8 writes presented at a
reset edge. Between the fall of rst_ni and the next edge, and at every edge while rst_ni is low,
the slave's ready signals and the master's valid signals must be low. Two runs of the same bench
check the bench itself: with ``+reset_lead_ps=4000`` rst_ni falls before the enable delay, and
with ``+reset_at_edge`` the design sees rst_ni only at the next rising edge, and in both no row
may change (the second fails only its port checks, as it should).

The external random programs keep the handlers in the ITCM, so every entry and return crosses
the boundary. A stub at address 0 enables the cache (about half of the seeds), enables it with
way 0 locked (about a third) or leaves it disabled, and jumps to the code. The memory model's
latency and backpressure follow the seed as for the directed programs.

``make top-long`` runs 200 random programs of 800 packets and 100 external ones (outside CI).

Parameter ends
~~~~~~~~~~~~~~

The top-level bench takes the parameters of ``hii_dsp_top`` and is built twice more, once with
every parameter at its small end and once at its large end:

===== ======= ======= ========== ========= =========
End   ITCM_KB DTCM_KB DTCM_BANKS ICACHE_KB IRQ_LINES
===== ======= ======= ========== ========= =========
small 8       16      8          4         8
large 64      64      16         16        64
===== ======= ======= ========== ========= =========

The model, the slave reference, the DTCM loading and final sweep, the upset probes and the
interrupt sources follow the build. The interrupt source model keeps its command words at the
top of the DTCM (DTCM words - 0x80 and - 0x40). The random programs scale their data
addresses with the DTCM, and with an ITCM below 32 KB they put the subroutine, handlers and
vectors at 0x1000 to 0x1680 and the interrupt start block and handlers above, which leaves 4 KB
of main code. The bench reports its parameters with ``+params``, and the runners assemble every
program with them as ``ITCM_BYTES``, ``DTCM_WORDS``, ``DTCM_BANKS``, ``ICACHE_KB`` and
``IRQ_LINES``, so that a program can place its stack, vectors and data inside the TCMs it has.

A directed program is left out of a build, and listed as SKIP with its reason, when it uses TCM
addresses that the top has at its default parameters and the build has not. The runner applies
this from the assembled program: a program byte or data word of the image there, an ``.equ``
value there (DTCM), an absolute operand, an ``lda`` address or a constant loaded into ``r0`` to
``r7``, ``sp``, ``ssp``, ``c``, ``bsa`` or ``bsac`` there, also through the register window (DTCM),
or a constant loaded into ``vbr`` there (ITCM).
We do this because most programs keep their stack at 0x7E00, vectors at 0x4000 and data in 4096-
word blocks, which a 16 KB DTCM and an 8 KB ITCM do not have. A program that runs anyway would
only take access faults, which the model follows, so it would pass without testing its case.
At the small end 111 of the 223 programs are left out, and at the large end none.

The kernels take compact buffer addresses when their default ones do not fit the DTCM (FIR
coefficients at 0x0800 and outputs at 0x1000, correlation outputs at 0x1800), with samples and
coefficients on other banks with 8 or 16 banks. The cache programs keep their stack at
``DTCM_WORDS`` - 0x100 and run at both ends. ``irq_line_ends`` enters line 0 and the highest line
of the build, nested by priority and in line order at equal priority. ``dma_tcm_ends`` has DMA
write and read the last two ITCM words (which the core then runs), the last DTCM pair, the first
word of the last bank and the first word past each TCM (DECERR).

``make test-top-small`` and ``make test-top-large`` run in CI: the ``cache_*`` programs,
``dma_tcm_ends`` and ``irq_line_ends``, 4 random programs from the ITCM and 2 from external
memory, the kernels with the FIR rate, and 20 single-bit, 10 double-bit and 10 register TCM
upsets with 10 single- and 6 double-bit cache upsets. ``make top-ends-long`` (outside CI) runs
at both ends every program that fits, 40 random programs and 20 external ones, the kernels and
1,000 single-bit, 200 double-bit and 200 register TCM upsets with 300 single- and 100 double-bit
cache upsets. The mac2 coefficient case and the never-read upsets of the campaign run at the
default parameters only, because the first keeps its data at 0x2900 to 0x5000 and the second
waits for scrubber passes timed for a 64 KB DTCM. The directed register cases also run at the
default parameters only, because their stack is at 0x7E00.

``make test-cycles`` runs the requirement's examples under the timing rules of ``isa.rst`` (Timing)
and fails on one cycle more than they allow: ``rpt 63`` inside two ``rptb`` levels with no ITCM
fetch after the first outer pass, ``rptb 255, end || lda r4, #buf`` followed by an access through
r4, back-to-back MACs into one accumulator, two stores of one packet on one bank, and a ``bcc.nz``
loop once the BTB predicts it. ``bcc_pair`` and ``bcc_dma`` delay a conditional branch's alternate
fill (a second branch right behind the first, one packet behind it, behind a jump and backward, and
DMA writes on the ITCM port) and check both the D hold that the timing rules give and a mispredict
of at most 5 cycles. ``bcc_next`` and ``ccall_loop`` take a branch to the next packet and a
``ccall`` on their first four passes and fall through on the other twelve. In ``bcc_next`` the
branch to the next packet may cost no cycle on any pass, and no pass after the loop's first may lose
one. ``bcc_next_taken`` checks the taken passes of the same run on their own. In ``ccall_loop``,
from the third pass that falls through, once the BTB has had two passes to forget the taken ones, no
cycle may be lost. ``bcc_back_queued`` and ``bcc_back_fetched`` close a loop with a backward ``bcc``
that has no BTB entry on its first pass. The short loop finds its start in the queue, which may cost
1 cycle on that pass and none on the later ones, and the 84-byte loop refetches its start, which may
cost 6 cycles, because its first packet and the byte after it reach into a second word.
``bcc_fall_queued`` is a loop whose backward ``bcc`` the BTB predicts taken while the predicted path
has already queued the fall-through, and its mispredicts may cost at most 5 cycles.
``bcc_nested`` runs an outer ``bcc.nz`` loop around a three-pass inner loop, with the outer branch
0 to 3 ``nop`` packets behind the counter's ``sub``, so that with up to 2 it lies in the words that
the inner branch's alternate fill keeps. Every taken pass of the outer branch after its first must
lose no cycle.
``bcc_slow_loops`` (written by ``dv/cycles/slow_loops.py``) runs ``bcc`` loops closed 28 to 46 bytes
after their start at four alignments from external memory with the cache disabled and late refills,
and counts the refills from the sixth pass on, at most one a pass.
``bcc_nests`` and ``bcc_nests_ext`` (written by ``dv/cycles/nested_loops.py``) nest ``bcc.nz``
loops two and three deep, in the ITCM and in external memory with the cache enabled, with 0 to 5
``nop`` packets between the outer ``sub`` and its branch and inner loops of 1, 2 and 3 passes, and
call each nest twice. Once the BTB has seen a branch taken, a taken pass may lose no cycle up to
the second packet at its target. Inner branches are measured on passes whose last resolution was
taken, and in external memory only the second call is measured. ``bcc_exit_ret`` falls out of a
trained loop straight into a ``ret`` and checks that mispredict against the limit.
``bcc_nest_marks`` (also written by ``dv/cycles/nested_loops.py``) runs the two-level nest of
three inner passes whose inner exit fill holds the trained outer branch, measured as in
``bcc_nests``, and three nests whose exit fill holds a branch that changes direction between
calls: an outer branch that falls through after 1 to 3 passes, a forward ``bcc`` taken in some
calls only, and a forward ``bcc`` that leaves a loop closed by ``b``. There each resolution is
compared with a two-bit counter trained on the branch's own resolutions, as the BTB is taken to
forget in ``ccall_loop``. A taken pass that the counter predicts may lose no cycle up to the
second packet at its target, and a forward branch that the counter does not predict may lose
none when it falls through. ``bcc_nest_fills`` measures in the same way the taken passes of the
inner branch of the nest with the forward ``bcc``, where three alternate fills share the two
buffers on every outer pass.
``bcc_deep_outer`` runs three-deep nests with no packet between each ``sub`` and its branch, the
first placed at 0x408, and measures the outer branch, which dispatches two packets after the middle
branch's mispredict. ``bcc_nest2_408`` and ``bcc_nest3_408_N`` are single nests at 0x408 reached by
straight code from reset. ``bcc_sweep2`` and ``bcc_sweep3`` (and their ``_ext`` forms from external
memory) hold 64 nests each, drawn from a fixed seed: 0 to 3 packets between each ``sub`` and its
branch, inner loops of 1 to 4 passes, outer loops of 8 to 24, target packets of 1 to 6 bytes and
entry offsets 0 to 15, every nest called twice. A taken pass behind a taken pass of the same branch
may lose no cycle up to the second packet at its target, straight code behind a trained taken
branch may lose none, and every fall-through costs at most a mispredict. ``bcc_reentry*`` measure
the same runs on the first taken pass behind a fall-through.

``make test-adc`` streams echo blocks from an ADC model through the slave into a DTCM ring with
a flag and an acknowledge per block. The firmware runs the correlation kernel on each block,
and every block's output is compared bit-exact with the NumPy model (1 seed and 6 blocks in CI,
8 seeds and 64 blocks in ``make adc-long``).

``make upset`` is the soft-error campaign and ``make test-upset`` its fixed-seed subset in CI.
Each trial puts one upset into the ITCM or DTCM SRAM model, or into one bit of a parity-
protected register, at a random cycle of a FIR, FFT, correlation or random-program run. A
single-bit upset must leave the results bit-exact. A double-bit or register upset must fault
the consuming packet precisely, with that packet the first difference from the model, or be
reported by the error unit with the error NMI.

Register trials also flip a stored bit or the parity bit of a configuration register: the MPU
registers, ICFG, XPAGE, ICCTRL, the watchdog setup, the scrub setup and the debug registers. Such an upset must be reported once by
its unit (kind 2 of its source, FE_ADDR at the register, FE_SYND 0, CNT_REG 1, NMI_STATUS bit
3 and the error NMI), and the run must still match the model packet by packet. The model keeps
no configuration parity, so the bench forces slot 10 on the model at every packet where the
design takes it while the upset MPU register or XPAGE holds bad parity. The kernels have no
handler at the error NMI's vector, so their register trials keep to the core's register files,
and the configuration bits are upset in the random programs, whose NMI vector halts.

Random cycles rarely put a register upset just before the one packet that tells a read from a
write, so ``--register-cases`` (in ``test-upset-reg``) runs the directed program ``reg_replace``
five times, each with one parity bit flipped before the first packet. An address-stage ``aadd``
reads its destination, so an upset of r5 must fault that packet with slot 10 (the model is
forced there) and be captured as a pointer parity error at its address. A 16-bit window store
reads the register it writes even where it replaces it whole, so an upset of the committed brc1
or of t3 must fault its ``st #k16`` with slot 10 and be captured in the same way. An ``amov``
replaces r4 and a 32-bit window store replaces the committed reta, which the window then reads,
so those two runs must stay bit-exact with no fault and no count.

The same option runs ``reg_routes``, which writes one register through each route that W has:
a DU result beside a window store, two window stores, cmpsel, a flag update of st0, exp and mpy,
loads into their own stepped pointer, a move beside a window store and 32-bit window stores, on
a1, a3, t0, t2, trn0, trn1, st0, r2, r4, r5, ssp, cfct, brc1, reta, bk2 and bsa2. A 400-cycle
``rpt`` then runs before the reads of the same registers. Each register is upset twice, in runs
of its own. An upset before the first packet must fault the route's packet where it reads the
register (slot 10, as for ``reg_replace``) and must leave the run bit-exact with no count where
the route replaces the register whole. An upset placed 100 cycles into the ``rpt`` (the cycle
is taken from a clean run's trace) must fault the first read behind it. An upset of cfct or
reta also sends the fault's entry to slot 14. A 16-bit window store to a pointer checks the
committed copy, and one to bk or bsa the address stage's copy, so both copies are upset.

Cache trials (``--cache`` and ``--cache-double`` of the campaign, ``test-upset-cache`` in CI) put a
single- or double-bit upset into a tag entry or data word of the instruction cache at a random
cycle of a ``cache_*`` program or a kernel moved to 0x100000. The results must stay bit-exact,
and an upset that a lookup reads while the cache is enabled counts in CNT_TAG or CNT_DATA with a
kind 0 capture of source 2 or 3 at the word's program byte address.

``make test-penalty`` measures the mispredict penalty of the ``penalty_*`` programs in the ITCM and
of the ``cache_penalty_*`` programs from resident cache lines from the retirement trace, and fails
on either above five cycles. It prints without bounding them the penalty of a mispredict into a line
that misses the cache, and that of ``cache_penalty_wrong_path``, whose correct path is resident
while fetch runs ahead past the end of the routine into lines that miss. ``cache_penalty_refill``
mispredicts between two resident paths while the cache refills a line that neither needs, and is
bounded like the others. The generated ``cache_penalty_dead_*`` programs do the same with the
unused line on the predicted path at three offsets of the branch (``cache_penalty_dead_N_LINE``),
one, two and three lines after the branch's own, with a second branch on the wrong
path whose alternate fill is read from resident lines between the unused words (0 to 3 packets
behind the first, at two alignments), and with a return into the ITCM followed by a mispredict
there. ``cache_penalty_into_refill`` mispredicts into the line being refilled and
``cache_penalty_into_miss`` into a missing line while another refill runs. Their figures are
printed and not bounded, and the runs are compared with the model. The generated programs without
a line in their name run at the default memory traffic and at the slow one (seeds 1 and 3).

Further generated programs sweep the phase of such an unused refill against the mispredict, and
run at seeds 0, 1, 2, 3, 5 and 6, which give every traffic shape of the memory model. In
``cache_penalty_phase_N`` a branch predicted not taken ends N words before the unused line. In
``cache_penalty_btb_N`` a forward branch that the BTB predicts taken after two taken passes falls
through, while fetch follows its target into the unused line N words later. In
``cache_penalty_after_N`` the unused refill is started by the wrong path of an earlier mispredict,
and a second branch N packets after that one's target is mispredicted while the refill runs.
``cache_penalty_refill_1b0280`` places ``cache_penalty_refill`` at 0x1b0280, and
``cache_penalty_refill_loop`` calls that routine from a loop in external code, taking the branch
on every other call, and bounds each of its mispredicts from the third pass on. From the bus log
the runner gives each measured branch the phase of the last refill at its retirement (before its
first beat, between its beats, writing its line, just after it) and prints the worst penalty of
each phase.

The ``cache_penalty_miss_*`` programs check that a correctly predicted branch does not make a real
miss on its own path dearer. Each has a twin with a plain packet or a ``b.l`` in the branch's
place, and the span from the routine's first packet to the first packet of the missing line may
be at most three cycles longer than in the twin, the words of the branch's alternate fill that
fetch reads ahead of sequential fetch. The bound is checked at seed 2, whose memory answers with a
fixed latency. At seeds 1 and 3 both figures are printed.
``make test-kernels`` runs the FIR, FFT and correlation kernels of
``dv/tests/cases/kernels`` on the design, compares their outputs bit-exact with NumPy integer models
and measures the FIR's MACs per cycle.

Cluster build
~~~~~~~~~~~~~

The top-level bench takes a parameter ``CORES``. ``make tb-cluster`` builds it once with
``CORES`` = 2, and every cluster program and seed runs on that one binary. Each core has an
instruction-set model of its own, compared packet by packet with that core's retirement trace.
Core 0 keeps every check of the single-core bench. Core 1 gets the program image in its ITCM
through its slave window before either core starts, and its checker, interrupt entry checker
and interrupt source model are instances of their own (``tb_core_check``).

A reference of the shared DTCM (``dv/tb/tb_share_pkg.sv``) keeps every write of a word with the
cycles in which it can have been written: a core store in its W cycle, a DMA write from its W
beat to its write response. For every read of a retired packet it lists the values that the
ordering rules of the interface allow, and the model is stepped with the values in turn until
one matches the trace. The read is placed in a window of cycles:

- It is made in AC1, so at least four cycles before its own trace record, and after the trace
  record of the core's sixth older packet.
- It comes after the latest store of its own core to that word (memory RAW interlock).
- Reads of one core are made in program order, so it is not earlier than the first cycle in
  which the core's previous read could have returned the value it did.
- A write of the other core or of DMA in the window gives the old or the new word. A 32-bit
  read takes both words in one cycle, so a value half from one store and half from another is
  refused.

The model's own value is tried first. A read accepted with another value is counted under the
rule that allowed it, and ``+share_trace`` prints each one. The final DTCM is compared with
core 0's model, and a word that two cores stored in one cycle may hold either value. The same
reference holds the cluster registers: CORE_ID, the doorbells and DBCFG, and the semaphores, whose
reads may return 0 while free only beside an acquire of the other core. An acquire while the
other core owns the semaphore fails the run, so two owners are never allowed. A doorbell entry
is accepted when DBCFG enables it, the running level is below its priority, INTM is clear and,
for an edge doorbell, a rise was written after the last entry.

Core 1's external loads and stores use core 0's memory and device models. Its FIFO loads take
the elements that the bus returned to core 1's reads (ID 5), each once, so at the end every
element the device popped has been taken by exactly one load of one core. Core 0's bus traffic
is compared beat by beat as in the single-core bench.

Programs end with core 0 halting after core 1. A program can name DTCM words and their final
values from its own specification (``+expect_words``), and background DMA reads and writes over
a word range (``+dma_traffic``). The programs of ``dv/tests/cases/cluster`` run at seeds 1 to 4:

======================= ===========================================================================
Program                 Checks
======================= ===========================================================================
kernels_separate        both cores run a 16-tap FIR with mac2 at once on banks of their own
kernels_shared          both cores run the FIR on one sample and coefficient table, outputs in
                        shared banks
message_flag            data words then a flag, read by the other core: no stale word (ERRORS 0)
store_load              store then load on both cores in 32 rounds, both old values allowed
sem_counter             200 increments under SEM[0], final count exact; the owner reads 0, a write
                        by the other core does not free
sem_fault               a semaphore read in a packet that faults leaves it free for the other core
doorbell                each core rings the other 8 times, every ring entered once
dr11_pairs              DR-11: 32-bit stores and loads at even and odd addresses of one shared
                        array with DMA on its banks, no torn value, both cores finish
dr12_xmem               DR-12: records through slow external memory under SEM[1] and by doorbell,
                        write responses 2 to 60 cycles late, no stale word
dr14_fifo               DR-14: both cores read FIFO A with entries flushing their loads, every
                        element taken once
sem_release_pair        an external record store and the SEM[0] release in one packet, write
                        responses 30 cycles late and memory changed only then: the other core
                        always loads the new record
doorbell_pair           an external record store and the ring of core 1 in one packet, write
                        responses as above: core 1's handler always loads the new record
unit_pairs              32-bit loads and stores of both cores to MPU_LO[0], WDT_CTRL and XPAGE
xmem_kept_pair_core1    core 1 alone runs a pair of FIFO loads flushed by a line raised with its
                        second read: the replay takes the kept answer, that FIFO is read once
======================= ===========================================================================

``make test-cluster-dry`` (in ``make test``) checks the programs themselves without the design:
two instruction-set models step in random order over one memory, with the cluster registers and
entries modelled plainly, at 8 seeds, and each run must halt on both cores and end with the
program's expected words. It found three faults in the programs as first written.

``make test-top-cluster`` runs these, then the top-level programs of ``CLUSTER_HELD_CASES`` and 4
random programs on the cluster build with core 1 held by fetch_en_i low (``+hold_core1``).
``make test-top-share`` runs the top-level programs on the default bench with the shared
reference in the path of every core-0 read (``+share_check``), which tests the reference
against a design with one core. ``+rtl_asserts_off`` keeps the design's assertions off, only to
see what the bench's own checks say after one has failed.

On this RTL all 68 runs of the 17 programs pass with the design's assertions on, and so do the
42 top-level programs and 4 random programs with core 1 held (``make test-top-cluster``).

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, two at a time, and ``make
formal-sva`` runs the same properties written as concurrent assertions in the simulator of the
tool set, on random stimulus that keeps the proofs' assumptions. Each harness drives the unit's
ports freely within the stated assumptions. The RTL is read with ``SYNTHESIS`` defined, so its
own concurrent assertions are left to simulation. A bounded proof gives its depth in cycles from
reset, and the cover runs show that the assumptions leave nested loop ends, an rpt on the last
packet of a body, queue loop-backs, each kind of repeat-state restore with a level or rpt
active, split stores, a DMA request taken after 8 refused cycles, a forced request taken
over a W store, and semaphore takes that meet, are flushed or are freed by the other side
reachable.

======================= =============================================== ============ =====
Proof                   States                                          Depth        State
======================= =============================================== ============ =====
``arb_banks8``,         a bank has at most one owner, a requester is    unbounded    runs
``arb_banks16``         granted only when it asks and is not blocked,
                        gets all of its banks with its row, data and
                        direction, and is refused only for a granted
                        requester of higher priority
``dmem_progress``       a DMA or debug request that keeps asking is     24           runs
                        accepted after at most 8 refused cycles
``dmem_progress_reads`` the same with no core stores in W               unbounded    runs
``dmem_progress_ecc``   the same with decoded words of zero data and    40           runs
                        free check bits, so every read may find any
                        error
``dmem_store_order``    once a DMA write has covered a word of a W      24           runs
                        store, W never writes that store afterwards, so
                        the DMA value is kept, and a DMA write that is
                        not forced waits for the banks of a W store
                        not yet written
``dmem_split``          a forced cycle with a W store holds W and       unbounded    runs
                        writes no store; in the other cycles two stores
                        of one packet on one bank take two W cycles, E
                        written in the first and F in the second, and
                        other stores take one
``dmem_responses``      a DMA or debug request is accepted only when it unbounded    runs
                        asks, and each accepted one gets exactly one
                        response two cycles later
``dmem_cluster_grants`` two cores: a 32-bit access or any access of two unbounded    runs
                        words takes both banks or neither, no bank goes
                        to both cores, and a forced read that asked in
                        the cycle before never loses to the other core
                        unless that core is forced as well
``dmem_cluster_dma``    two cores: a DMA or debug request that keeps    24           runs
                        asking is accepted after at most 8 refused
                        cycles
``dmem_cluster_rwait``  two cores, DMA and debug idle: a read loses to  14           known
                        the other core in at most 2 cycles of its stay
                        in AC1
``dmem_cluster_swait``  the same for a store in W                       14           known
``dmem_cluster_covers`` both cores forced, a read taken after 2 lost    cover 16     runs
                        cycles, 32-bit stores of both cores in one
                        cycle, both W stages losing to each other
``dbg_order``           with ``hii_dbg_arb`` in front, debug goes first unbounded    runs
                        and the losing DMA request holds, and every
                        response reaches the owner of its request
``dbg_bounds``          no core stores: a debug request is taken within unbounded    runs
                        8 refused cycles, a DMA request within 8 plus
                        one for each debug access that went ahead
``hazard``              no packet leaves D, sits in AD, leaves R or     unbounded    runs
                        starts its AC1 read while an older packet still
                        has to write what it reads (W results are
                        bypassed to R and X), a hold stops its stage
                        and the full stages behind it up to the first
                        empty one and never an empty stage, and every
                        packet stays, moves one stage on, leaves W or
                        is flushed, never lost or doubled
``repeat_pfu``          next packet, repeat, rptc, brc, rsa and rea     12           runs
                        after each dispatch equal a reference of the
                        repeat rules, the packet under rpt runs
                        count + 1 times, a level ends after count + 1
                        passes, counters stay below their loaded value,
                        an outer level is unchanged by an inner one,
                        and a legal program never faults
``repeat_dispatch``     the same on the D-stage logic alone             10           runs
``repeat_unbounded``    the same on the D-stage logic, 8-bit counts,    unbounded    runs
                        properly nested bodies
``restore_flush_0_13``  after a fault at W or an interrupt taken at a   cycles 0-13  runs
                        waiting packet, rpt, rptc and the active levels
                        with their brc, rsa and rea equal the committed
                        state of the reference, the committed copy
                        equals it in every cycle, and the flags saved
                        in cfct equal the reference whenever no ret or
                        reti is in flight
``restore_flush_14``    the same in cycle 14                            cycle 14     runs
``restore_flush_15``    the same in cycle 15                            cycle 15     runs
``restore_mispredict``  the same after a mispredict, with the state     13           runs
                        after the branch
``restore_entry_0_10``  the same after an interrupt take, with the      cycles 0-10  runs
                        state after the youngest packet left in place,
                        and the entry saves the flags and rptc in cfct
                        and ends every level
``restore_entry_11``    the same in cycle 11                            cycle 11     runs
``restore_entry_12``    the same in cycle 12                            cycle 12     runs
``restore_return_0_10`` the same with ret and reti, which restore the   cycles 0-10  runs
                        flags and rptc from cfct
``restore_return_11``   the same in cycle 11                            cycle 11     runs
``restore_return_12``   the same in cycle 12                            cycle 12     runs
``cluster``             a semaphore is never held by two cores, a held  unbounded    runs
                        entry names its holder, a flushed take leaves
                        the entry free from the next cycle, core 0
                        takes a free entry that both cores read in one
                        cycle, and slave and debug reads change no
                        entry
======================= =============================================== ============ =====

The restore proofs on faults, interrupt takes and returns are split by the cycle of their
checks, so that no part runs long. Cycles count from reset (cycle 0). The first part checks
every cycle up to its last, and each later part unrolls the same model to its own cycle and
checks that cycle alone (the ``skip`` option of SymbiYosys), so the parts of a proof together
check every cycle to its depth: 16 for ``restore_flush`` and 13 for ``restore_entry`` and
``restore_return``. A later part does not assume the checks of earlier cycles. In ``make formal``
at ``FORMAL_JOBS=3`` and a load average of 8 to 15 the slowest part, ``restore_flush_15``, took
157 s, where the unsplit proofs had taken up to 1,026 s in the release CI rehearsal.

The wait proofs of the cluster DTCM fail: ``dmem_cluster_rwait`` in 4 cycles from reset,
when both cores' reads are forced in one cycle on one bank, and ``dmem_cluster_swait``
when a forced read of one core delays the other core's store. ``test-dmem-dual`` prints the
longest waits it meets (at seeds 1 to 7, reads 7 cycles and stores 6); the known issue ``dmem-cluster-wait`` gives
the cases. ``dmem_cluster_grants`` fails at step 6 on a copy of ``hii_dmem_cross`` whose
requests keep off only the banks the other core contests, and ``test-dmem-holds`` fails on a copy
whose contest takes a core's AC1 valid input unregistered.

``make dmem-equiv`` proves ``hii_dmem`` at ``CORES = 1`` equal to the single-core unit it was
made from, at both parameter ends, with the yosys equivalence passes (``equiv_make``,
``equiv_simple``, ``equiv_induct``). The RAM wrappers are taken out of both, so their read data
is one shared input and their controls are compared as outputs. The new input ``banks_i``,
unused with one core, is removed first, and the flops of core 0's event queue, now inside
``hii_dmem_events``, take their old names. It then runs the same check on a copy with one
planted change (core reads no longer wait for a starved DMA request), which must fail. The
times below are of one thread on a shared machine.

================================ ============== =========================== =========
Parameters                       Compared bits  Result                      Run time
================================ ============== =========================== =========
default (32,768 words, 16 banks) 13,469         equivalent                  66 s
8,192 words, 8 banks             10,677         equivalent                  21 s
8,192 words, 8 banks, planted    10,677         not equivalent, 19 unproven 25 s
================================ ============== =========================== =========

``make formal-planted`` shows that the split parts still find a fault. It puts one fault into a
copy of ``hii_pfu`` for each split proof and runs that proof's parts on the copy, and a fourth
fault for ``restore_mispredict``, which a W that holds while R resolves makes reachable:

======================= ================================================ ======================
Proof                   Fault                                            Parts that fail
======================= ================================================ ======================
``restore_flush``       a restart at W or at a waiting packet keeps the  all three, in cycles
                        speculative state instead of the committed copy  11, 14 and 15
``restore_entry``       an interrupt take restores the committed copy    all three, in cycles
                        without the packets it leaves in place           7, 11 and 12
``restore_return``      a packet dispatched in the cycle a ret commits   ``restore_return_12``
                        keeps the old cfct (Design review, R3-7)         alone, in cycle 12
``restore_mispredict``  a mispredict drops the repeat-state changes of   the proof, in cycle 11
                        an older packet that W holds
======================= ================================================ ======================

The ret fault is found only in cycle 12, so that part is needed for it. Each fault failed on the
reference's checks of the repeat state or on the check of the saved flags, never on a time-out.
``make formal-planted FORMAL_JOBS=2`` took 8 minutes at a load average of 21 to 34. With the
fourth fault, ``make formal-planted FORMAL_JOBS=1`` took 12 and 8 minutes in two runs at a load
average of 10 to 20, and every part failed as the table gives.

``restore_covers`` also reaches an interrupt take while W holds its packet, an entry that moves
from AD to AC1 while W holds, and a mispredict beside a packet that W holds. The assertion bench
of the restore harness holds W three cycles of every four in every fourth program.

We state these assumptions:

- Reset is applied in the first cycle only.
- DTCM proofs run at 8 banks and 64 words (8 rows per bank, so 3-bit rows), and the debug port
  proofs assume a debug request at most every 16 cycles, one access per command. The address,
  bank and row logic is the same at every size. The SRAMs are cut and every proof reads the
  shipped SECDED decoder. Except in ``dmem_progress_ecc`` no decoder may find an error, as when
  every word read is a codeword. In ``dmem_progress_ecc`` decoded words hold zero data and free
  check bits, which reach every syndrome, since only the decoder's verdict decides progress. W
  keeps its stores while held, a refused DMA or debug request keeps asking unchanged, and core
  reads and the scrub register bus are free. The debug-port covers allow core stores, because
  with core reads alone no request is refused for more than 7 cycles.
- The cluster DTCM proofs run ``hii_dmem`` with two cores at 8 banks and 64 words. AC1 keeps its
  reads until it advances or is flushed, and advances only when the unit gives no AC1 hold. W
  keeps its stores while held. The bank vectors of each core are decoded from its AC1 and W
  requests, which stay while their stage stays, as the registered vectors of the core do. AC2
  and R always advance. No decoder finds an error. The wait proofs leave DMA, debug and the
  scrub registers idle, as the target for the wait on the other core states.
- ``dmem_progress_ecc`` is a bounded proof (bmc3, depth 40) at the same size, with all three
  core read ports, the DMA and debug port and the scrubber active. Before bmc3 its model is
  reduced by ABC's sequential cleanup, rewriting and signal correspondence. These only remove
  logic outside the property's cone and merge signals proven equal in every state reachable
  from reset, so the bound covers the same traces.
- The interlock harness models the stage registers with the update rule of ``hii_core`` (a held
  stage keeps its packet, a stage behind a hold or flush takes a bubble), with packets that name
  4 registers and 3-bit word addresses. Restarts follow the contract that ``hii_hazard``
  asserts: no W flush or R mispredict on a held stage, wait flushes only with a wait, and an
  entry only with AD empty and without register operands.
- Repeat programs have packets of two bytes from address 0, 8 of them in ``repeat_unbounded``
  and 4 in the others. Counts are 0 to 3 (0 to 255 in ``repeat_unbounded``), the packet after
  rpt and the last packet of a body are plain, a body ends after its rptb, and no rptb meets two
  active levels. ``repeat_pfu`` runs the whole flow unit with an empty pipeline, a queue that follows
  redirects at once, may run empty and, where it is told it holds the body, loops back as
  ``hii_iq`` does, and D may hold. ``repeat_dispatch`` and ``repeat_unbounded`` hold the
  speculative state as ``hii_pfu`` does between dispatches.
- The restore proofs run ``hii_pfu`` with the stage registers of ``hii_core`` and the holds and
  flushes of ``hii_hazard`` behind it, 4 packets of two bytes repeated over the whole address
  space (so that vectors and return addresses land in them) and counts of 0 to 3. A program
  adds bcc, ret and reti to the kinds above. No bcc, ret or reti sits under rpt or on the last
  packet of a body, and the frame that every ret and reti reloads has no repeat flag set (its
  rptc bits are free). Each proof turns on one kind of event, and ``restore_return`` also takes
  interrupts. Every vector lands on the first packet, so the proofs take faults with slot 2 and
  interrupts with slot 1 (NMI) or 16 only. Faults are taken at W on any packet but an entry, so
  the slot 14 entry is not covered. An entry never waits on the external data unit, because its
  frame goes to the DTCM. A ret or reti carries the register use the decoder gives it, so a reti
  waits in D while a ret is in flight. No packet writes a flow register from X, and there are no
  calls, debug writes or mode changes.
- The semaphore proof runs ``hii_cluster_regs`` with two cores. Core, slave and debug requests
  on the block are free, except that a core pair sits on an even address and a core never
  signals a commit and a cancel in one cycle. Takes, commits, cancels and stores may come in
  any order, also beside each other. No stored bit is upset, so parity stays good. A core holds
  an entry from the read that returned 1 until its own store to it, the cancel of that read
  while still tentative, or a slave or debug store to it. Planting a cancel that frees nothing,
  or a take that ignores the other core's take in the same cycle, makes the proof fail (run by
  hand on copies, not in a make target).
- The reference carries its state after each packet through the stage registers. A fault at W
  and a take at a waiting packet give the committed state, a mispredict the state after the
  branch, and an interrupt take the state after the youngest packet left in place. A reti
  restores its flags when it commits.

Not covered: ``hii_iq`` itself, a core read meeting a DMA write of the same word, and ECC
write-back cancellation. ``restore_return`` found that the speculative state kept the old cfct
when a packet was dispatched in the cycle in which a ret committed (Design review, R3-7); it
passes since the ret's reload wins.
``repeat_pfu`` stays bounded because neither k-induction nor PDR closed on the whole flow unit,
and ``repeat_dispatch`` keeps the improperly nested bodies that the invariants of
``repeat_unbounded`` leave out.

Requirement corner cases
------------------------

=============================================================== =========================================== ========
Case                                                            Test                                        State
=============================================================== =========================================== ========
interrupt on the last packet of an rpt nested in two rptb       test-intc-top, ``irq_rpt_nested``           runs
a pair whose second instruction faults after the first has      ``fault_pair_data_access``, illegal-pair    runs
moved a pointer                                                 programs
a double-bit error on a dual MAC's coefficient read             ``mac2_coef`` in test-upset                 runs
a branch target straddling two lines, bus error on the second   ``cache_bus_error`` in test-top,            runs
                                                                test-icache
a DMA write to the word the core reads that cycle               ``dma_race`` in test-top                    runs
interrupt latency while W holds three cycles of every four, as  ``whold_forced``, ``whold_reads_forced`` in runs
two cores storing into one bank make it                         make latency (one core, W hold forced)
=============================================================== =========================================== ========

Review cases still open
-----------------------

- Register upsets that an entry reads (reta, cfct, st1, ssp, vbr, rptc, the repeat flags and
  rea): the entry goes to slot 14 and the handler runs. The case of ssp outside the DTCM runs
  as ``entry_fault_ssp``, the reta, ssp and vbr upsets as parity cases of test-core, and the
  rest as register trials of the upset campaign, which was run with 1,000 register trials on
  two seeds on this RTL but not in full.

The external device cases (START/RESULT behind a store and a faulting older packet, FIFO loads
flushed by interrupts at one and two levels) run as the ``xmem_*`` programs, the interrupt
latency cases as ``make latency`` and the debug cases as ``make test-jtag-top``.

Cluster build
-------------

The cluster build (CORES = 2) gets a top-level bench of its own, a unit bench for the shared
units that change and two proofs. Every test above stays as it is and must pass on the default
build (CORES = 1) unchanged, apart from cycle counts that the new hold and interrupt take
shorten, which ``make latency`` and ``make test-cycles`` bound as before.

This part was written before the cluster build, as its plan. What runs now is described with
the benches it runs on: the two-core top-level bench and its programs (Top-level tests, Cluster
build), the unit benches test-cluster, test-cluster-cores1, test-intc-doorbell,
test-dmem-dual, test-dmem-holds, test-axi-cluster, test-slave-map, test-slave-cluster,
test-jtag-cluster, test-dbg-cluster and test-core-cluster, and the proofs ``cluster`` (a
semaphore never has two owners and a flushed take leaves it free), ``dmem_cluster_grants``,
``dmem_cluster_dma``, ``dmem_cluster_rwait`` and ``dmem_cluster_swait`` in make formal. The
programs of this plan that do not run yet are ``cluster_core_id``, ``cluster_irq_latency``,
``cluster_irq_both``, ``cluster_axi``, ``cluster_errors``, ``cluster_dma``, ``cluster_jtag``,
``cluster_fir_both``, ``dma_core1_decerr`` and ``jtag_debug1_bypass``, so the two-core
interrupt latency, the FIR rate of both cores at once, error routing, DMA into core 1, the halt
group on real cores and the default build's answers at core 1's addresses are not tested at the
top. The others run under the names of the top-level bench: ``cluster_flag`` and
``cluster_store_load`` as ``message_flag`` and ``store_load``, ``cluster_sem_count`` and
``cluster_sem_fault`` as ``sem_counter`` and ``sem_fault``, ``cluster_sem_external`` and
``cluster_doorbell_external`` as ``dr12_xmem`` and ``doorbell``, ``cluster_pair32`` as
``dr11_pairs`` and ``cluster_fifo_flush`` as ``dr14_fifo``.

==================================== ===================== ====================================== ========
Test                                 Target                Checks                                 State
==================================== ===================== ====================================== ========
cluster registers and DTCM between   bench in              CORE_ID on each bus, DBELL writes from planned
the cores                            ``dv/unit/cluster``   every source and two in one cycle,
                                                           semaphores (acquire, owner release,
                                                           ignored writes, slave and debug view
                                                           and free, both cores in one cycle, a
                                                           read against a release, flush and
                                                           commit of an acquire not yet final),
                                                           DBELL and SEM parity with their
                                                           events, and the arbiter with two port
                                                           sets against a reference of the rules
                                                           in the interface (Between the cores):
                                                           the favoured bit of each pair,
                                                           alternating reads, store turns, stores
                                                           on one word, forced reads, 32-bit
                                                           accesses against every requester, DMA
                                                           and debug forced after 8 cycles,
                                                           write-back cancel from both cores, and
                                                           reset in traffic
==================================== ===================== ====================================== ========

``make test-cluster`` builds ``hii_dsp_top`` with CORES = 2 and runs programs on both cores, each
compared packet by packet with its own instance of the instruction-set model over the shared
DTCM. A core read that meets the other core's store or a DMA write of its word in that cycle is
accepted with the old or the new word and nothing else, as the ``dma_*`` programs do for DMA.
The other parameters keep their defaults. The programs:

- ``cluster_core_id``: both cores boot one image and branch on CORE_ID, and the slave and debug
  read CORE_ID through both windows and both debug registers.
- ``cluster_flag`` and ``cluster_store_load``: the ordering examples of the interface
  (Between the cores) in a loop with random stalls on both cores. The flag must always bring
  the new data, a store and load pair may read old values on both cores, and with a CORE_ID
  read between them at least one core must read the new value.
- ``cluster_sem_count``: both cores add to a shared counter under each semaphore in turn, and
  the final count must be exact. ``cluster_sem_fault`` faults and watchpoint-restarts packets
  after their semaphore read and checks that the semaphore is free from the cycle of the flush.
- ``cluster_sem_external`` and ``cluster_doorbell_external`` (design review DR-12): a producer
  and a consumer core pass records through slow external memory under a semaphore and by
  doorbell, with random write-response latency, edge and level doorbells and rings swept against
  the receiver's clear. Every record must arrive whole and once.
- ``cluster_pair32`` (DR-11): both cores store and load 32-bit values in one shared array in
  every alignment, with DMA contending. No 32-bit value may be seen half old, and a bounded
  cycle watchdog checks progress.
- ``cluster_irq_latency`` (DR-13): the interrupt latency of each core, and of both at once,
  while both cores store twice per packet into one bank, measured as ``make latency`` does and
  failed above 14 cycles.
- ``cluster_fifo_flush`` (DR-14): both cores read one device FIFO and are flushed by interrupts
  in mid-load, and both run one driver at one ITCM address. Every sample must be counted
  exactly once.
- ``cluster_irq_both``: a line enabled at both cores is entered by both, and a doorbell enters
  through slot 80 below a line of equal priority.
- ``cluster_axi``: both tiles on the AXI master, with IDs 0 to 2 and 4 to 6, the tiles
  alternating on each channel and one transaction per source, against the AXI4 protocol
  checker.
- ``cluster_errors``: a DTCM error found by a core's read goes to that core's error unit, one
  found by the scrubber, DMA or debug to core 0's, an ITCM error to its tile's, and a DBELL or
  SEM parity upset to core 0's as source 15.
- ``cluster_dma``: DMA into both ITCMs, the DTCM and both register windows.
- ``cluster_jtag``: DEBUG and DEBUG1 with the busy status shared across them, memory commands
  of each core, and the halt group for each cause of a halt, with the other core taking its halt
  request within 2 cycles, and a resume and a step of each core alone.
- ``cluster_fir_both``: both cores run the 64-tap FIR over 256 samples at once on separate banks,
  outputs bit-exact against the NumPy model, and each must sustain at least 1.9 MACs per cycle.

In the default build, ``dma_core1_decerr`` in ``make test-top`` checks that core 1's ITCM and
register window answer DECERR and that 0x8330 to 0x833F, DBCFG and DBPEND read as zero and
ignore writes, and ``jtag_debug1_bypass`` in ``make test-jtag-top`` checks that code 0x09
selects BYPASS.

========================= ================================================ ============ ========
Proof                     States                                           Depth        State
========================= ================================================ ============ ========
``dmem_cluster_progress`` with two core port sets and DMA and debug idle,  to be given  planned
                          a core read or store waits at most 2 cycles on
                          the other core, a 32-bit access gets both banks
                          of its pair in one cycle or neither, and the
                          favoured bit passes as specified
``semaphore_exclusion``   a semaphore is never owned by two cores, a       to be given  planned
                          flushed or faulted acquire leaves it free in the
                          cycle of the flush, and of two reads of a free
                          semaphore in one cycle core 0's takes it
========================= ================================================ ============ ========

Each property also runs as a concurrent assertion in ``make formal-sva``.
``dmem_cluster_progress`` runs at the sizes of the DTCM proofs above, and its depth is given
when it runs.

The hold and take rules of both builds change what ``hazard`` and the ``restore_entry`` proofs
state: a hold stops the stages back to the first empty one, and an interrupt take flushes D, AD
and AC1 but keeps an AC1 packet that has read the register window. Those proofs and their
harnesses follow the new rules.
