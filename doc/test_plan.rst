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
synchronizers and clock gate         test-sync,            latency, reset release, gating         runs
                                     test-clock-gate
DTCM                                 test-dmem,            banks, arbitration, ECC write-back,    runs
                                     test-dmem-small       DMA ordering, scrubber
ITCM                                 test-itcm,            fetch, ECC, partial DMA writes         runs
                                     test-itcm-small
front end                            test-fe               queue, BTB, alternate buffers, loops   runs
decoder                              test-decode           every opcode, illegal pairs            runs
address generation                   test-agu              every mode, circular, bit-reversed     runs
data computation                     test-du               MAC, ALU, shifter, modes, parity       runs
core bring-up                        test-core             trace records, idle and wake, two      runs
                                                           entries, a register parity fault
instruction-set model                test-iss              hand-worked cases from the spec        runs
assembler                            test-asm              every opcode and field class           runs
==================================== ===================== ====================================== ========

Top-level tests
---------------

``make test-top`` assembles and runs every program in ``dv/tests/cases`` and 20 random
programs of 300 packets, and compares every retired packet and the final DTCM with the
instruction-set model. Their list and what each covers is in ``dv/tests/cases/README.rst``.
They cover every instruction group, addressing mode, status mode, pairing rule (legal and
illegal), interlock class of design review DR-5, bank conflicts, branches, calls, nested
repeats and the mispredict cases of DR-1 and DR-3. ``idle_wake`` is known to fail until the
interrupt controller exists.

``make top-long`` runs 200 random programs of 800 packets (outside CI).

``make test-penalty`` measures the mispredict penalty of the ``penalty_*`` programs from the
retirement trace. ``make test-kernels`` runs the FIR, FFT and correlation kernels of
``dv/kernels`` on the design, compares their outputs bit-exact with NumPy integer models and
measures the FIR's MACs per cycle.

Requirement corner cases
------------------------

=============================================================== =========================================== ========
Case                                                            Test                                        State
=============================================================== =========================================== ========
interrupt on the last packet of an rpt nested in two rptb       interrupt tests                             planned
a pair whose second instruction faults after the first has      ``fault_pair_data_access``, illegal-pair    runs
moved a pointer                                                 programs
a double-bit error on a dual MAC's coefficient read             fault campaign on the DTCM                  planned
a branch target straddling two lines, bus error on the second   cache tests                                 planned
a DMA write to the word the core reads that cycle               test-dmem (unit); top-level with the slave  planned
=============================================================== =========================================== ========

Review cases still open
-----------------------

These come from the second design review and wait for their units.

- An external store to a device START register followed by a load of its RESULT register: the
  device model checks that the load arrives after the store's response. An older packet that
  faults at W after a younger external load was ready: the device sees no read.
- A polling load flushed by an interrupt whose handler loads the same address, and nested
  loads from two FIFOs flushed at two levels: each FIFO is popped exactly once and each load
  gets its own data.
- Upsets in reta, cfct, st1 and ssp before an exception: the entry goes to slot 14 and the
  handler runs. The case of ssp outside the DTCM runs today as ``entry_fault_ssp``.
- Interrupt latency with a store, a load of the same word and a register-window access in D
  when the line rises: at most 14 cycles to the handler's first packet in D.
- DMA loads new code behind a polling loop, then ``isync``: the new code runs. A reset after
  external code changes: no stale cache line hits.
