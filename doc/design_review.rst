Design review
=============

The plan was reviewed twice by reading it against the requirements and working concrete cases
through it. The table keeps each fault that held for the plan, its fix and the test or run that
covers it. "passes" means the named tests run in ``make test`` and pass, "partial" that part of
the fix or its test waits for a unit that is not built, and "open" that the unit that carries
the fix is not built yet and the case is in the test plan.

First review
------------

===== ============================================ ======== ==================================================== ======================================== ========
Case  Failing case                                 Severity Fix                                                  Test or run                              State
===== ============================================ ======== ==================================================== ======================================== ========
DR-1  mispredict restored pointers and repeat      high     keep everything up to the branch; repeat state and   ``mispredict_pointer``,                  passes
      state from the committed copy, so a mac2              mode from the branch packet, pointer file rebuilt    ``mispredict_loop_end``,
      in X lost its pointer steps                           from the committed copy and the AD writes carried    ``mispredict_in_loop_body`` in test-top
                                                            in W, X and R
DR-2  one interrupt entered twice while its entry  high     entry-in-flight flag with the entry's level;         test-core (two entries, each taken       passes
      was in flight                                         running priority raised at injection, rolled back    once), test-intc-top,
                                                            on flush, acknowledge at commit                      ``irq_entry_flushed``
DR-3  one alternate buffer could not hold the      medium   targets in D, two tagged alternate buffers, D hold   test-penalty (24 programs, 5 cycles),    passes
      5-cycle mispredict bound                              when a fill cannot finish, fills first on the port,  ``branch_close_two``, ``branch_close_
                                                            fetch not frozen by execution holds                  three``, ``mispredict_hold_fill``,
                                                                                                                 test-fe, ``bcc_pair`` and ``bcc_dma``
                                                                                                                 in test-cycles
DR-4  loop-back split between D and fetch drifted  high     D alone decides loop-back; fetch's jump is a         ``rptb_*``, ``rpt_single``,              passes
                                                            prediction reloaded from D; queue replacement        ``call_in_loop``,
                                                            clears retention                                     ``mispredict_in_loop_body``, test-fe
DR-5  registers written in X or W but read in D    high     W writes both copies; D holds RAW and WAW for        ``interlock_*`` in test-top              passes
      or AD read stale values                               D/AD-read registers; serializing writes
DR-6  ECC write-back overwrote a newer write       high     write-back cancelled by any write to the word from   test-dmem, test-itcm                     passes
                                                            the cycle of its read on
DR-7  user-mode change not seen by fetch and       medium   mode is speculative D state carried per packet and   ``priv_user_*``, ``trap_reti`` and the   passes
      privilege checks                                      per redirect; a mode-bit write serializes            ``mpu_*`` programs in test-top
DR-8  interrupt latency unbounded behind external  medium   a packet waiting on an external load or write-       test-intc-xmem (loads on the bus or      passes
      accesses                                              buffer space can be flushed by an entry              waiting to issue, stores waiting for
                                                                                                                 buffer space, answers kept at a line's
                                                                                                                 and the NMI's level)
DR-9  cache parity missed double-bit upsets        medium   SECDED on cache data and tags, used to detect,       test-upset-cache, make upset, test-      passes
                                                            refetch on any error                                 icache
DR-10 register parity checked only in X            high     parity checked where each register is read (D, AD,   test-du, test-agu, test-core parity      passes
                                                            R, X)                                                cases in D, AD, AC1, R, X and W; t0/t1
                                                                                                                 offsets are checked in AD and condition
                                                                                                                 operands in R
===== ============================================ ======== ==================================================== ======================================== ========

Second review
-------------

===== ============================================ ======== ==================================================== ===================================== ========
Case  Failing case                                 Severity Fix                                                  Test or run                           State
===== ============================================ ======== ==================================================== ===================================== ========
R2-1  an external load reached the bus before an   high     an external load is issued only when no older        test-xmem, the ``xmem_*`` programs    passes
      older external store, or before an older              packet is in X or W and every posted store has its   with the START/RESULT device model
      packet that then faulted                              write response (interface, AXI4 master)              in test-top
R2-2  the one kept late read response went to the  high     one kept response per nesting level, given only to   test-xmem, test-intc-xmem,            passes
      wrong load or was overwritten by a nested             the replay of the flushed packet after the matching  ``xmem_fifo_irq`` and
      flushed load                                          reti (interface, AXI4 master)                        ``xmem_fifo_irq_nested``
R2-3  a fault in the entry's own frame push        high     entries push on the supervisor-only ssp; an entry    ``entry_fault_ssp`` in test-top,      passes
      (parity of reta, cfct, st1 or sp, or sp in            whose push would fault goes to slot 14 without a     parity cases of test-core, register
      an unmapped area) repeated forever                    push and reloads ssp, reta, cfct and st1 (isa,       trials of the upset campaign
                                                            Entries and returns)
R2-4  interrupt latency reached about 18 cycles    medium   the entry also flushes the packets in AD and AC1     test-intc-top (worst 11 cycles over   passes
      behind a store, a load of the same word and           and undoes their AD and repeat-state changes         random takes)
      a serializing access                                  (interface, Interrupt entry)
R2-5  old instructions ran after DMA rewrote the   medium   the cache sweeps its tags after every reset before   ``dma_itcm``, ``cache_isync`` and the passes
      ITCM or external code, because queued bytes           the first fetch; ``isync`` discards the queue, both  ``cache_reset_*`` programs in
      and cache valid bits survived                         alternate buffers and the whole cache, including     test-top, test-icache
                                                            the locked way
===== ============================================ ======== ==================================================== ===================================== ========

Release review
--------------

Before release we worked the finished design through the same kind of cases again, with the
timing and layout runs, the netlist checks, new proofs and the test gaps that the known-issues
list named. Each finding below was a fault of the design, not of a test. The state is that of
the release run of ``make test``, except R3-9 and R3-10, which were fixed after the release and
whose state is that of ``make test``. Both cost cycles, never results.

===== ============================================ ======== ==================================================== ===================================== ========
Case  Failing case                                 Severity Fix                                                  Test or run                           State
===== ============================================ ======== ==================================================== ===================================== ========
R3-1  the top missed 64 MHz by 0.16 ns on the      medium   the forced read's event room is decided a cycle      ``make synth-hii_dsp_top`` (meets),   passes
      DTCM path from the read ports' pending                early into a flop, and core and scrubber reads wait  ``make pnr``, ``dmem_progress_ecc``
      checks through a forced DMA read's room               behind a request that has waited 7 cycles            and ``dbg_bounds`` in make formal,
                                                                                                                 test-dmem
R3-2  a ``reti`` that ended an exception handler   high     the entry writes its kind into cfct (bit 12 line,    ``irq_exception_in_handler``,         passes
      taken inside a level-3 handler released               bit 11 NMI), and a ``reti`` releases only what its   ``irq_nmi_exception`` in test-top,
      level 3, so a level-2 line entered early              cfct names (instruction set, Entries and returns)    test-intc
R3-3  an upset in an MPU region, ICFG, XPAGE,      high     parity on every configuration register, a            test-mpu, test-intc, test-xmem,       passes
      ICCTRL, the watchdog setup, the scrub                 continuous check that reports each bad entry once,   test-err, test-icache, test-dmem,
      setup or a debug register went unreported             a denial with slot 10 at the consuming packet and a  test-dbg, test-upset-reg and the
      and could open or close memory                        safe outcome for the others (interface,              register trials of make upset
                                                            Configuration parity)
R3-4  an illegal instruction in the last word of   low      pairing is decided by the opcode and the next P      ``cov_rptb_third_fetch``,             passes
      fetched code: the model and the design                bit, not by legality, and a fetch fault of the P     ``illegal_p_byte_fetch``,
      disagreed on whether its P byte is read               byte ranks above slot 2 (instruction set, Packets)   ``illegal_reserved_last_byte``
R3-5  a fetch bus error on bytes that a packet     medium   the core reports kind 3 at the packet's address      ``jtag_fetch_error`` in               passes
      used faulted the packet but reached the               when the packet faults                               test-jtag-top
      error unit nowhere
R3-6  from unknown flops the DTCM's DMA read       low      the flag loads only behind a valid stage             ``make x-start``                      passes
      stale flag took an empty stage's unknown
      bank and row and went unknown
R3-7  a packet dispatched in the cycle a ``ret``   high     the ret's reload of reta and cfct wins where the     ``restore_return`` in make formal     passes
      committed overwrote the ret's reload of               dispatched packet left them                          and make formal-sva
      cfct, so a later entry or ret restored the
      wrong repeat flags
R3-8  an MPU region with bad parity over a         high     supervisor checks pass over a region with bad        test-mpu, test-iss, register trials   passes
      handler denied the handler itself, so the             parity as if disabled; user checks still fault       of test-upset-reg
      core entered slot 10 without end                      with slot 10 (interface, MPU)
R3-9  a ``ccall`` that falls through costs 5       low      AD leaves the sp step of a ``ccall`` out of the      ``ccall_loop`` in test-cycles,        passes
      cycles on every pass, where the instruction           speculative pointer file, R drops the frame stores   ``irq_ccall_fall`` and
      set gives a correctly predicted branch none           of one that falls through in place, and a taken one  ``ccall_fall_fault`` in test-top
                                                            replays the step through its mispredict
R3-10 a taken ``bcc`` to the next packet loses     low      D takes the BTB mark of a ``b``, ``bcc``, ``call``   ``bcc_next_taken`` and ``bcc_next``   passes
      cycles on every pass once the BTB has                 or ``ccall`` dispatched as taken to the next packet  in test-cycles
      learned it                                            as correct, and a ``bcc`` to the next packet takes
                                                            no alternate fill and the never-true condition, so
                                                            it never mispredicts and the BTB does not learn it
===== ============================================ ======== ==================================================== ===================================== ========

Follow-up review
----------------

After the release we read it again for lost cycles, proofs and runs that did not fit the
half-hour CI run, and the open items of the known-issues list. New top-level programs written
from the instruction set alone found R4-2 and R4-3. The state is that of ``make test`` unless
the row names another run.

===== ============================================ ======== ==================================================== ===================================== ========
Case  Failing case                                 Severity Fix                                                  Test or run                           State
===== ============================================ ======== ==================================================== ===================================== ========
R4-1  a ``bcc`` without a BTB entry that D         low      a redirect from D searches the words the queue has   ``bcc_loop``, ``bcc_back_queued`` and passes,
      predicts taken always refetched, so the               passed and only moves the head when the target is    ``bcc_back_fetched`` in test-cycles   partly
      first pass of ``bcc_loop`` lost 6 cycles,             there (1 cycle); a target that must be fetched                                             open
      more than a mispredict                                still costs 3, 6 or 8 cycles (``perf-static-taken``)
R4-2  a ``ccall`` that falls through faulted on    high     the frame faults (slot 12 outside every data         ``ccall_sp_unmapped``,                passes
      the frame it never pushes: slot 12 when sp            region, slot 3 for a user frame on ssp or vbr) and   ``ccall_frame_outside``,
      lies outside every data region                        the MPU denial travel to R and fault only a taken    ``ccall_user_window`` in test-top,
                                                            ``ccall`` (instruction set, Branches and calls)      test-agu
R4-3  a call frame pushed onto the register        high     both window stores of a packet commit at W, and a    ``ccall_frame_window``,               passes,
      window wrote a0 and lost a1, and ``ret``              second window read of a core register is made in R   ``call_frame_window``,                partly
      then read cfct from the reta pair                     (a frame on another unit's registers is still read   ``frame_window_straddle`` in          open
                                                            once per packet, ``frame_window_units``)             test-top
R4-4  no test showed that a 16-bit window store    medium   none needed; the test was added and the design       ``window-store-brc1`` and             passes
      that replaces a register whole faults on              faults as written (instruction set, Registers)       ``window-store-t3`` in
      its parity error                                                                                           test-upset-reg
R4-5  the restore proofs on faults, entries and    medium   each proof is split by the cycle of its checks at    ``make formal``, ``make               passes
      returns took up to 17 minutes in CI                   its full depth, and ``make formal-planted`` shows    formal-planted``
                                                            that every split still fails on a planted fault
R4-6  mutant 72 (the reset value of the queue's    low      proven equivalent in a miter of two queues driven    ``dv/mutants/eqy/mutant-72.sby``      passes
      retention flag) survived every test                   by one flow unit, whose loop levels reset inactive
R4-7  ``jtag_boot_nmi`` was once seen to fail at   medium   the object cache is replaced by one keyed by         ``make jtag-seeds`` (130 of 130)      cause not
      another bench seed                                    content that copies its objects; it had rewritten                                          proven,
                                                            precompiled headers in place, which builds a                                               listed
                                                            binary from mixed sources
R4-8  ``.ci/run`` took 67 to 102 minutes, because  medium   each case runs in its own process, generated code    ``bash .ci/run``                      see
      the bench's test sequence was one coroutine           is split and compiled on every core, each bench is                                         README
      of 145,785 lines compiled on one core and             built once per parameter set, coverage runs in CI
      the same bench was built five times                   in one schedule with the tests
R4-9  ``hii_dmem`` held 627 lines of logic, past   low      the DMA and debug port moved to ``hii_dmem_dma``,    yosys equivalence with the unsplit    passes
      the split rule                                        proven equal to the unsplit unit                     unit (``syn/README.rst``)
R4-10 the equivalence run on the routed netlist    medium   the routed netlist is proven equal to the            ``make equiv-routed``                 passes on
      ended undecided                                       synthesized one register by register, and that                                             release RTL
                                                            netlist to the RTL
===== ============================================ ======== ==================================================== ===================================== ========

Cluster review
--------------

The later work of a second core sharing the DTCM and a dual-core lockstep checker was reviewed
in the same way before its design, against the requirements and the released specification.
The cluster build (CORES = 2) now runs both cores at the top. The state of each case is that of
the runs named, and the lockstep checker is not built yet.

===== ============================================ ======== ==================================================== ========================================== =============
Case  Failing case                                 Severity Fix                                                  Test or run                                State
===== ============================================ ======== ==================================================== ========================================== =============
DR-11 per-bank favoured bits deadlocked two 32-bit high     one favoured bit per even and odd bank pair, and a   ``dr11_pairs`` in make test-top-cluster    passes
      stores on one bank pair, and an ldl split by          32-bit access gets both banks of its pair in one     (seeds 1 to 4, DMA on the same banks),
      its own store read half of the other core's           cycle or neither, against every requester            make test-dmem-dual,
      stl                                                   (interface, Between the cores)                       ``dmem_cluster_grants`` in make formal
DR-12 a semaphore release or a doorbell overtook   high     every cluster register access waits in AC1 until its ``dr12_xmem`` in make test-top-cluster     passes
      the core's posted external stores, so the             core's write buffer is empty and every posted store  (write responses 2 to 60 cycles late),
      other core read stale external data under             has its response (interface, Cluster registers)      make test-core-cluster
      the lock
DR-13 with both cores storing twice per packet     medium   in both builds a hold freezes stages only back to    take and hold: the ``whold`` cases of make take and hold
      into one bank, W holds kept the entry in D            the first empty one, and an interrupt take flushes   test-latency (11 cycles with W held in     pass on one
      for 17 cycles, and a read could wait 3                D, AD and AC1, restored as a mispredict in front of  85 % of the cycles, one core),             core; the
      cycles on the other core                              AC2 (interface, Interrupt entry). Every cycle lost   test-intc-top, ``hazard`` and the restore  2-cycle bound
                                                            to the other core counts towards the 2-cycle         proofs in make formal; the bound:          is missed
                                                            forcing bound                                        ``dmem_cluster_rwait`` and
                                                                                                                 ``dmem_cluster_swait`` in make formal,
                                                                                                                 make test-dmem-dual-bound
DR-14 the kept answers of flushed external loads   high     each core keeps its own answers, matched only by its ``dr14_fifo`` in make test-top-cluster     passes
      were shared, so one core's replay read a              own loads (each tile's external data unit)           (both cores on one FIFO, entries flushing
      device FIFO again or took the other core's                                                                 their loads, every element taken once)
      answer
DR-15 in lockstep, core 1's clock gate followed    high     in lockstep, core 1's gate enable is core 0's        lockstep suite with idle woken by every    open
      its own controller, so core 1 never woke              delayed by two flops on the free clock, with the     interrupt kind and by debug (comes with
      from idle and every idle test flagged a               delay lines and the checker on the free clock        the lockstep checker)
      mismatch
===== ============================================ ======== ==================================================== ========================================== =============

The interrupt latency of two cores storing into one bank at once, the case DR-13 names, is not
run yet: the ``whold`` cases stand in for the second core with a forced-cycle flag raised by the
bench. The 2-cycle bound of DR-13 was attempted twice. With the plan's order the two cores'
reads can both be forced in one cycle on one bank, and then one of them loses a third cycle, so
the bound cannot hold together with the plan's other rules. The build measures 7 cycles for
reads and 6 for stores (make test-dmem-dual at seeds 1 to 7). A second order, which claims a
bank only in a cycle the access's own core would grant it, measured 3 cycles, but its grant
proof did not finish within 15 minutes and it was not taken.
