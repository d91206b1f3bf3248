Interface
=========

This note specifies what is seen at the ports and registers of ``hii_dsp_top``: the ports and
parameters, the program and data maps, the memory-mapped registers, the bus behaviour, debug,
exceptions, the retirement trace, resets and every place where two requests can meet on one
address or resource. The instruction set is in ``isa.rst``.

The complex has two clock domains. ``clk_i`` runs the core, both tightly coupled memories, the
instruction cache and both AXI ports (64 MHz on IHP SG13G2). ``tck_i`` runs the JTAG TAP and
is asynchronous to it (up to 10 MHz).

Parameters
----------

============== ======= ============ =========================================================
Parameter      Default Range        Meaning
============== ======= ============ =========================================================
ITCM_KB        32      8 to 64      ITCM size in KB (power of two)
DTCM_KB        64      16 to 64     DTCM size in KB (power of two)
DTCM_BANKS     16      8 or 16      DTCM banks
ICACHE_KB      8       4 to 16      instruction cache size in KB (power of two)
IRQ_LINES      32      8 to 64      interrupt lines
CORES          1       1 or 2       cores, 2 for the cluster build (Cluster build)
============== ======= ============ =========================================================

Ports
-----

================== ===== ======= =================================================================
Port               Dir   Width   Description
================== ===== ======= =================================================================
clk_i              in    1       core clock
rst_ni             in    1       asynchronous reset of the clk_i domain, active low
fetch_en_i         in    C       core k makes its first fetch after reset only while bit k is high
boot_addr_i        in    C x 24  address of core k's first packet after reset
test_en_i          in    1       test mode: clock gates open
irq_i              in    N       interrupt lines (N = IRQ_LINES), asynchronous
m_axi_*            both          AXI4 master, 64-bit data, 32-bit address, 4-bit ID
s_axi_*            both          AXI4 slave, 32-bit data, 32-bit address, 4-bit ID
tck_i              in    1       JTAG clock
tms_i, tdi_i       in    1       JTAG mode select and data in
trst_ni            in    1       JTAG reset, asynchronous, active low
tdo_o, tdo_oe_o    out   1       JTAG data out and its output enable
core_idle_o        out   C       core k is stopped by idle
halted_o           out   C       core k is halted by debug
err_nmi_o          out   C       core k's error NMI is pending
reset_req_o        out   1       a watchdog asks for a reset (held until rst_ni)
trace_o            out   C       retirement trace of core k (hii_pkg::trace_t each)
================== ===== ======= =================================================================

C is CORES. Bit or entry k of a per-core port belongs to core k, and with CORES = 1 each of
these ports is the single port of the default build. reset_req_o is one bit in both builds and
is high while either core's watchdog asks for the reset.

The AXI signals follow the AXI4 names with a direction suffix (``m_axi_awvalid_o``,
``m_axi_awready_i``, ``m_axi_awid_o``, ``m_axi_awaddr_o``, ``m_axi_awlen_o``,
``s_axi_wdata_i``, ``s_axi_bresp_o`` and so on). Lock, QoS, region and user signals are not
present.

Program map
-----------

Program addresses are 24-bit byte addresses.

======================= ==================================================================
Range                   Target
======================= ==================================================================
0x000000 to ITCM - 1    ITCM
ITCM to 0x0FFFFF        fetch access fault (slot 13)
0x100000 to 0xFFFFFF    external program through the instruction cache; AXI address is
                        0x8000_0000 + program address
======================= ==================================================================

Data map
--------

Data addresses are 16-bit word addresses.

======================= ==================================================================
Range                   Target
======================= ==================================================================
0x0000 to DTCM - 1      DTCM (32 K words by default)
DTCM to 0x7FFF          data access fault (slot 12)
0x8000 to 0x83FF        memory-mapped registers
0x8400 to 0xBFFF        data access fault (slot 12)
0xC000 to 0xFFFF        external window: AXI byte address is
                        0x4000_0000 + 2 x (XPAGE x 0x4000 + offset), where offset is the
                        word address - 0xC000 (a pair on its even word)
======================= ==================================================================

The DTCM bank of a word address is its high address bits joined with bit 0. With W words per
bank, bank = {addr[log2(DTCM words) - 1 : log2(2W)], addr[0]} and the row is
addr[log2(2W) - 1 : 1]. An even word and the odd word above it are one row of an even and an
odd bank, so a 32-bit operand is read in one cycle.

The core cannot read the ITCM as data. DMA and debug reach both memories.

Cluster build
-------------

With CORES = 2 the complex holds two tiles. A tile is one core with its own ITCM, instruction
cache, external data unit, MPU, interrupt controller, error unit, clock gate and debug run
control. The tiles share the DTCM with its scrubber, the AXI master, the AXI slave, the TAP
with the debug crossing, and the cluster registers. Core 0 is the core of the default build.
What this note says of the core holds for each core, with the differences given in each
section.

Each core sees:

- its own ITCM at program address 0 and its own cache over the external program space, which
  both cores share (a refill of either core reads the same AXI address for a program address),
- its own core registers (0x8000 to 0x80FF) and unit registers at 0x8100 to 0x83FF: the
  interrupt controller, MPU, error unit, debug counters, XPAGE and ICCTRL,
- the shared DTCM, the shared DTCM registers (0x8320) and the shared cluster registers
  (0x8330), at the same addresses from both cores (the ITCM scrub enable in SCRUB_CTRL acts on
  both ITCMs),
- the external data window through its own XPAGE, on the shared AXI master.

Every irq_i line goes to both interrupt controllers, and software enables each line at the core
that serves it. A line enabled at both cores is entered by both, and each controller keeps and
clears its own pending bit. Each controller also has a doorbell line, which the other core
rings through the cluster registers (Interrupt controller and Cluster registers).

Errors are reported per tile. An error found by a core's fetch, read ports, registers, cache or
AXI transactions goes to that core's error unit, and so does the parity event of one of its
tile's configuration registers. An error in a tile's ITCM found by DMA, debug or the ITCM
scrubber goes to that tile's error unit. An error in the DTCM found by the scrubber, DMA or
debug (for either core) goes to core 0's error unit, and so do the parity events of the shared
registers (the scrub setup and the cluster registers). Each error unit counts and captures as
in the default build, so CNT_DTCM_C and CNT_DTCM_U of core 1 count only errors found by core 1's
reads.

Each watchdog counts while its own core is not halted by debug, and raises that core's error NMI.
err_nmi_o[k] follows core k's NMI_STATUS. The debug counters of a core count the cycles and holds of
that core, and stop while that core is halted. Each core's clock gate stops that core alone, and the
other tile and the shared units stay on clk_i. rst_ni resets both tiles and the shared units, and
trst_ni resets the debug registers of both cores with the TAP and the crossing.

Memory-mapped registers
-----------------------

Every register is 16 bits wide. Addresses not listed read as zero and ignore writes. The whole
window is reachable by the AXI slave and by debug. The core's accesses are checked by the MPU
like any data access, so supervisor mode reaches the window unless a region denies it, and in
user mode an access faults unless a region allows it.

A 32-bit core operand (Lmem, as in ``ldl`` and ``stl``) reaches two registers in one access,
as it does in the DTCM: the register at the even address in bits 15:0 and the register above
it in bits 31:16. A 32-bit load has the effects of two 16-bit loads in order, the even register
first, so a 32-bit load of CYC_LO returns in bits 31:16 the counter bits that the same load
latches into CYC_HI, and likewise for STALL_LO. A 32-bit store writes both registers in one
cycle, and they end as after two 16-bit stores in that order. Each half otherwise behaves as
a 16-bit access to its address, so an unlisted word reads as zero and a read-only register
ignores its half of a store. The AXI slave and debug make 16-bit accesses only.

A packet can make up to three window reads (its two data operands and its coefficient operand)
and two window stores, and each reaches its own registers. The core makes the reads in AC1, one
per cycle, before any store of the packet. The order of the reads within the packet is not
specified, so software that needs the order of reads with side effects (CYC_LO and CYC_HI, for
example) makes them in separate packets or as one 32-bit load. Both stores into core registers are written when the packet commits. Of two
stores into other units' registers, the first instruction's store is made when the packet
commits and the second instruction's in the next cycle, so the second one's value is kept
where they meet on one register.

Core registers
~~~~~~~~~~~~~~

The core register with index i (see ``isa.rst``) is at 0x8000 + 2i for bits 15:0 and at
0x8000 + 2i + 1 for bits 31:16. A write to the low half replaces bits 15:0 and leaves the
other bits. A write to the high half replaces bits 31:16 and leaves the other bits,
so bits 39:32 of an accumulator are reached by ``mov`` only. The high half of a 16-bit register
reads as zero and ignores writes, and rptc ignores writes. In user mode a window write to ssp
or vbr faults with slot 3, and a write to st1 leaves INTM and UM unchanged.

Interrupt controller (0x8100)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ========= ======= ===============================================================
Address      Name      Reset   Fields
============ ========= ======= ===============================================================
0x8100 + n   ICFG[n]   0x0000  bit 0 enable, bit 1 edge (0 level), bits 6:4 priority (7 is
                               highest), for line n
0x8140 + j   IPEND[j]  0x0000  pending bits of lines 16j to 16j + 15; write 1 clears an edge
                               line's pending bit
0x8144       IRUN      0x0000  bits 7:0 active priority levels (stack as a bit set), bit 8 the
                               error NMI is active, read only
0x8145       ICTRL     0x0000  bit 0 acknowledge mode: 0 at entry commit (fixed), reserved
0x8146       DBCFG     0x0000  doorbell line, fields as ICFG (cluster build)
0x8147       DBPEND    0x0000  bit 0 doorbell pending; write 1 clears it for an edge doorbell
                               (cluster build)
============ ========= ======= ===============================================================

ICFG and IPEND registers of lines at or above IRQ_LINES read as zero. Writes to IRUN and ICTRL
are ignored. In the default build DBCFG and DBPEND read as zero and ignore writes.

Each line passes a two-flop synchronizer into a pending register, and the offer to the core is
computed from the pending register into a register of its own. A line change that meets the
setup time before rising edge k is in the pending bit after edge k + 2 and in the offer after
edge k + 3. An edge line's pending bit is set by a rising edge of the synchronized line and
cleared when its entry commits or when 1 is written to its IPEND bit. A level line's pending bit
is its synchronized input, and writes and acknowledges leave it alone. A line changed from level
to edge keeps its pending bit.

The controller offers the highest-priority pending enabled line whose priority is above the
highest IRUN bit, the lower-numbered line first at equal priority. The error NMI request of the
error unit is offered above every line, unless the NMI is already active, and INTM does not mask
it. The offer carries the vector slot (16 + line, or 1 for the NMI) and the priority.

When an entry commits, the core acknowledges it with its slot and priority. For a line this
clears an edge line's pending bit and sets the IRUN bit of the priority, and for the NMI it sets
the NMI active bit. A committed ``reti`` releases what its cfct names (see the instruction set,
Entries and returns): with cfct bit 11 set it clears the NMI active bit, with bit 12 set it
clears the highest IRUN bit, and with neither it leaves IRUN and the NMI active bit unchanged.
A cfct with both bits set, which only software can make, releases both. So an exception taken
inside an interrupt handler does not lower the running level when its own handler returns.
The core answers an acknowledge and a release on separate commits, never in one cycle.
While an entry is between injection and commit, the core itself blocks lines of its level and
below (and every further NMI), so that IRUN needs to change only at commit.

The offer is empty in the cycle after an acknowledge, a release by ``reti`` or any write to the
block, and is then computed from the new state, so a line is never offered from the state before
its own acknowledge, a release, a clear or a configuration change. A ``reti`` that releases
nothing leaves the offer as it is.

In the cluster build the controller of core k also has a doorbell line, which is bit 0 of
DBELL[k] (Cluster registers). It is a line like the others, with its configuration in DBCFG and
its pending bit in DBPEND, and the rules above apply to it with these differences:

- it has no synchronizer, so a DBELL write in the cycle before edge e changes the line at edge
  e, and the change is in the pending bit after edge e + 1 and in the offer after edge e + 2,
- its vector slot is 80 whatever IRQ_LINES is, and at equal priority it ranks below every line,
- its entry is a line entry, which sets cfct bit 12 and the IRUN bit of its priority and is
  released by ``reti`` as a line's is.

The controller also drives a wake signal for ``idle``. It is high, registered like the offer,
while any enabled line is pending or the error NMI is requested, whatever the priorities, IRUN
and INTM.

Every ICFG register and DBCFG hold a parity bit (see Configuration parity). A line whose ICFG
has bad parity is treated as disabled: it is neither offered nor wakes the core, and its pending
bit keeps following its input or edges as before. A line whose ICFG has just been upset can
still be in the offer register for one cycle, because the offer is computed from the check's
flag. The line is offered again, from its new configuration, once software writes its ICFG.

MPU (0x8180)
~~~~~~~~~~~~

============ ============ ======= ===========================================================
Address      Name         Reset   Fields
============ ============ ======= ===========================================================
0x8180 + 4r  MPU_LO[r]    0x0000  region r start, bits 15:0
0x8181 + 4r  MPU_HI[r]    0x0000  region r end (inclusive), bits 15:0
0x8182 + 4r  MPU_EXT[r]   0x0000  bits 7:0 start bits 23:16, bits 15:8 end bits 23:16
0x8183 + 4r  MPU_ATTR[r]  0x0000  bit 15 enable, bit 14 space (0 program, 1 data), bit 5 SR,
                                  bit 4 SW, bit 3 SX, bit 2 UR, bit 1 UW, bit 0 UX
============ ============ ======= ===========================================================

Bits 13:6 of MPU_ATTR read as zero and ignore writes. Program regions compare 24-bit byte
addresses and data regions 16-bit word addresses (bits 23:16 ignored). The highest-numbered
enabled region that contains the address decides. Outside every region, supervisor accesses
are allowed and user accesses are denied. A region whose end is below its start contains no
address.

The regions do not apply to the MPU registers (0x8180 to 0x81FF), so that no map can lock out
its own change. Supervisor mode always reaches them. A user-mode read faults with slot 5 and a
user-mode write with slot 6, also inside a region that gives user mode the rest of the window.
The AXI slave and debug reach them with supervisor rights.

Fetch is checked in F2, under the mode carried with the fetch, once per aligned 4-byte fetch
word at the address of its lowest byte. A denied word enters the queue with the MPU error on
its four bytes, and only a packet that uses one of them faults (slot 4, at W). Program regions
should therefore start at a multiple of 4 and end at one less than a multiple of 4, because a
word that straddles an edge takes the decision of its lowest byte.

Data is checked in AC1 on the addresses computed in AD, under the packet's mode. Every
operand read on port B, C or D is checked as a read and every store on port E or F as a write.
A read-modify-write operand is checked both ways. A 32-bit operand is allowed only when both of
its words are. A denied read faults the packet with slot 5 and a denied write with slot 6, and
slot 5 is taken when a packet has both. The fault is precise at W like any other data fault,
so the packet commits nothing and its pointer updates are undone. Entry pseudo-packets are
checked as supervisor writes, and an entry whose frame push is denied goes to slot 14 as
described in the instruction set.

A denied read has no effect outside the core:

- a register-window read is not made, so a read with a side effect (CYC_LO, STALL_LO) does not
  take place,
- an external load is not issued,
- a DTCM read still reads its banks, because the check is kept off the bank request path, and
  its data is dropped. The packet reaches R, so an error in a word it read is reported as for
  any core read. A corrected word is counted, captured and written back (kind 0), and an
  uncorrectable word is counted and captured as kind 1, while the packet faults with slot 5,
  not 9.

Faults found before AC1 outrank the MPU, including its slot 10. These are the fetch faults, illegal instructions and
pairs, privilege faults (including a user-mode window store to ssp or vbr), register parity
faults of the address stage, a data address outside every data region (slot 12) and an entry
frame outside the DTCM. The MPU in turn outranks every fault found later, which are a parity
fault of a register-window read or of a register read in X, an uncorrectable word (slot 9) and
a load bus error (slot 8).

The frame faults of a ``ccall`` (slots 3 and 12, the MPU's slot 6 and its slot 10) keep this
order among themselves, but they are taken in the read stage and only when the ``ccall`` is
taken. A parity fault of a register that its condition reads in that stage therefore outranks
them.

Every MPU register holds a parity bit (see Configuration parity), and a region has bad parity
while any of its four registers has. A check reads a region when the region's stored enable bit
is set, its space bit matches the access and the address lies between its stored start and
end, whether or not the region decides. A user-mode check that reads a region with bad parity
denies the access, and the packet that consumes it faults with slot 10 instead of the MPU slot:

- a fetch word gets the parity error in place of the MPU decision. It ranks as slot 4 does,
  below a fetch outside every program region (slot 13) and above a code or bus error of that
  word. Only a packet that uses one of its bytes faults, as for slot 4, and the error of the
  lowest byte decides,
- a data operand makes its packet fault with slot 10 at W. Slot 10 from the MPU ranks above
  slots 5 and 6 of the same packet, and otherwise where the MPU ranks (below). A ccall's frame
  stores fault only when it is taken, as for slot 6.

A supervisor-mode check, entries included, passes over a region with bad parity as if the
region were disabled, and the regions left decide as usual. The error handlers and their frames
therefore never meet the region that they must report and rewrite, so a bad region that covers
a handler cannot hold the core in slot 10. The continuous check reports the region with the
error NMI in either mode, and supervisor code that must not rely on a region while it is bad
reads NMI_STATUS.

A region whose stored enable bit is clear, or whose space bit names the other space, is read by
no check, so an upset that clears the enable bit is found by the continuous check alone. The
MPU registers themselves are never checked against the regions, so software can always rewrite
a bad region. The packet that faults this way reports no error event of its own, because the
continuous check reports the register.

An MPU write is a register-window store, and it serializes. Every data access of a younger
packet is checked under the new map. Fetch words that reach F2 after the write commits are
checked under the new map too, but the queue and its retained loop bodies keep the words
fetched before, and a redirect whose target is still queued uses them. Software therefore runs
``isync`` after changing a program region and before it relies on the change, including before
a ``reti`` into user code. Until the ``isync``, a packet may have been checked under either
map.

Error unit (0x8200)
~~~~~~~~~~~~~~~~~~~

============ =========== ======= =============================================================
Address      Name        Reset   Fields
============ =========== ======= =============================================================
0x8200       FE_STATUS   0x0000  bit 15 valid, bit 14 overflow, bits 10:8 kind, bits 3:0
                                 source
0x8201       FE_ADDR_LO  0x0000  address bits 15:0 of the first error
0x8202       FE_ADDR_HI  0x0000  bits 7:0 address bits 23:16, bits 12:8 DTCM bank
0x8203       FE_SYND     0x0000  bits 6:0 syndrome, or the register index for a parity error
0x8204       FE_CLEAR    0x0000  write 1 to bit 0 clears FE_STATUS valid and overflow
0x8210       CNT_ITCM_C  0x0000  ITCM corrected
0x8211       CNT_ITCM_U  0x0000  ITCM uncorrectable
0x8212       CNT_TAG     0x0000  cache tag errors (refetched)
0x8213       CNT_DATA    0x0000  cache data errors (refetched)
0x8214       CNT_REG     0x0000  register parity errors, every register file
0x8215       CNT_AXI     0x0000  AXI error responses (used fetch, load, posted store)
0x8220 + b   CNT_DTCM_C  0x0000  DTCM bank b corrected
0x8230 + b   CNT_DTCM_U  0x0000  DTCM bank b uncorrectable
0x8240       WDT_CTRL    0x0000  bit 0 enable; writing 0x5A5A restarts the count and leaves
                                 the enable as it is
0x8241       WDT_LOAD    0xFFFF  timeout in units of 256 cycles
0x8242       WDT_COUNT   0x0000  units of 256 cycles left, read only
0x8243       NMI_STATUS  0x0000  bit 0 watchdog, bit 1 uncorrectable error outside a packet,
                                 bit 2 AXI store error, bit 3 configuration parity; write 1
                                 clears
============ =========== ======= =============================================================

The source field is 0 ITCM, 1 DTCM, 2 cache tag, 3 cache data, 4 data-unit registers
(accumulators, t0 to t3, trn0, trn1), 5 address-unit registers (pointers, circular registers,
st2), 6 program-flow registers (st0, st1, repeat registers, reta, cfct, vbr), 7 AXI master,
8 MPU registers, 9 ICFG, 10 XPAGE, 11 ICCTRL, 12 watchdog setup (WDT_CTRL, WDT_LOAD), 13 scrub
setup (SCRUB_CTRL, SCRUB_RATE), 14 debug registers (DBG_CTRL, BPn, WPn) and 15 cluster
registers (DBELL, SEM, cluster build).
The kind field is:

==== ============== =================================================================
Kind Name           Event
==== ============== =================================================================
0    corrected      single-bit TCM error corrected, or cache code error refetched
1    uncorrectable  uncorrectable word a packet used from fetch or a core read port
2    parity         register parity error, reported by the packet that faulted, or a
                    configuration register with bad parity (sources 8 to 15)
3    fetch bus      AXI error response on refill bytes that a packet used
4    load bus       AXI error response on an external load
5    store bus      AXI error response on a posted store
6    DMA            uncorrectable word read by DMA or debug
7    scrub          uncorrectable word found by a scrubber
==== ============== =================================================================

The first error is captured when FE_STATUS is not valid. Events of one cycle are taken in source
order ITCM, DTCM, core, cache, AXI, MPU, ICFG, XPAGE, ICCTRL, scrub setup, debug registers, cluster
registers and watchdog setup. Every event that finds the capture valid, or loses to an earlier
source in its cycle, sets the overflow bit. FE_ADDR holds the word address in the DTCM, the index of
the 32-bit word (byte address / 4) in the ITCM, the program byte address for the cache, the address
of the packet that used the bytes for a fetch bus error, the address of the faulting packet for a
register parity error, the register's data word address for a configuration parity error, or its
debug register index for source 14 (FE_SYND is then 0), and the data word address for a load or
store bus error. Every event counts in its array's counter, also while the capture is full. Each
read that corrects a word counts, so a word read again before its correction is written back counts
again. Counters saturate at 0xFFFF and are cleared by a write of any value.

Kinds 1 and 2 are reported for the packet that reads the item, which faults precisely if it
commits. A DTCM read by a packet that is flushed before it commits may or may not be counted and
captured. An uncorrectable ITCM word is reported once for the packet whose bytes it holds, and
FE_ADDR names the word of the lowest faulting byte. A word that fetch read ahead and no packet used
is not reported. The ITCM reads the word again for the report, and FE_SYND holds the syndrome of
that read. The faulting packet waits in W until the event is counted and captured, so the capture
and CNT_ITCM_U hold it from the cycle the packet leaves W. The slot 9 entry for such a word
therefore starts four cycles later than for other faults, and later still while a starved DMA
request or another ITCM event goes ahead of the report. Kinds 6 and 7, an uncorrectable error that
no packet consumes, set NMI_STATUS bit 1, kind 5 sets bit 2 and a configuration parity event (kind
2, sources 8 to 15) sets bit 3. The
watchdog counts down in units of 256 cycles while it is enabled and
the core is not halted by debug. On reaching zero the first time it sets NMI_STATUS bit 0 and
reloads from WDT_LOAD. Reaching zero again before software restarts the count asserts
reset_req_o, which stays asserted until rst_ni. Writing 0x5A5A to WDT_CTRL and enabling the
watchdog both reload the count and end the first timeout. A write of WDT_LOAD takes effect at
the next reload.

The watchdog setup is two configuration entries with a parity bit each: the enable bit of
WDT_CTRL and WDT_LOAD. A write of 0x5A5A leaves the enable entry and its parity alone. While
the enable entry has bad parity the watchdog counts as enabled, from WDT_COUNT as it stands,
so an upset can never stop it. While WDT_LOAD has bad parity, a reload takes 1, so an upset can
never lengthen the timeout. Reads return the stored values as they stand.

Writes and events of one cycle meet as follows. An FE_CLEAR write goes first, so an event of
that cycle is captured. A counter write clears the old value, and the events of its cycle
still count. A write of WDT_CTRL other than 0x5A5A sets the enable from bit 0, and enabling
means writing 1 while the watchdog is disabled. While disabled, WDT_COUNT holds its value. A
unit is 256 counting cycles from the cycle after the enabling or restarting write, so a
timeout takes effect after 256 x WDT_LOAD counting cycles (a WDT_LOAD of 0 acts as 1), and
WDT_COUNT reads WDT_LOAD in the first unit and 1 in the last. A restart or enable in the cycle
of a timeout is taken and the timeout is not, and a reload in the cycle of a WDT_LOAD write
uses the previous value. Clearing NMI_STATUS bit 0 does not end the first timeout.

err_nmi_o is high while any NMI_STATUS bit is set. A bit that becomes set, also while others
are set, requests the error NMI, which is entered through slot 1 whatever st1.INTM is. The
request starts in the cycle after the event and is withdrawn in the cycle after its entry
commits, so one event is entered once, and a handler clears the status bits it has handled. A
bit counts as becoming set when it was clear, or when it is set in the cycle of its
write-1-clear. An event for a bit that is already set requests nothing, so an event that
arrives between a handler's read of NMI_STATUS and its write-1-clear is counted and captured
but not entered again.

Debug counters (0x8280), external data (0x8300), cache (0x8310) and DTCM (0x8320)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ =========== ======= =============================================================
Address      Name        Reset   Fields
============ =========== ======= =============================================================
0x8280       CYC_LO      0x0000  counts every clk_i cycle while the core is not halted, also
                                 while it sleeps in idle, bits 15:0 (reading it latches bits
                                 31:16)
0x8281       CYC_HI      0x0000  latched cycle counter bits 31:16
0x8282       STALL_LO    0x0000  cycles with a hold at D, bits 15:0 (latching as above)
0x8283       STALL_HI    0x0000  bits 31:16
0x8300       XPAGE       0x0000  bits 14:0 page of the external data window, read when a
                                 load is issued or a store is posted; bit 15 reads as zero
0x8310       ICCTRL      0x0000  bit 0 lock way 0, bit 1 cache enable
0x8320       SCRUB_CTRL  0x0000  bit 0 DTCM scrub enable, bit 1 ITCM scrub enable
0x8321       SCRUB_RATE  0x0100  cycles from the start of one DTCM scrub step to the start of
                                 the next, at least 4, or 5 after a step that writes a
                                 correction back, plus the cycles a step waits for its bank
                                 (the ITCM steps every 256)
0x8322       SCRUB_ADDR  0x0000  next DTCM word to scrub, read only
0x8323       SCRUB_FIXED 0x0000  DTCM words corrected by the scrubber, saturating, cleared by
                                 a write
============ =========== ======= =============================================================

Cluster registers (0x8330)
~~~~~~~~~~~~~~~~~~~~~~~~~~

============ =========== ======= =============================================================
Address      Name        Reset   Fields
============ =========== ======= =============================================================
0x8330       CORE_ID     k       bit 0 the number of the core whose register bus made the
                                 access, read only
0x8332 + k   DBELL[k]    0x0000  bit 0 doorbell line of core k, k = 0 or 1
0x8338 + s   SEM[s]      free    semaphore s, s = 0 to 7 (below)
============ =========== ======= =============================================================

These registers exist only with CORES = 2. In the default build 0x8330 to 0x833F read as zero
and ignore writes like every unlisted address, so CORE_ID reads 0 and a semaphore read returns
0x0000 and takes nothing, and core accesses to them are timed as to any other register. In the
cluster build the block is shared by the cores and answers at the same addresses to both,
through both slave register windows and to debug for either core. Unlisted bits and addresses
of the block read as zero and ignore writes.

Each core has its own register bus, which carries one access per cycle, the core's first, then
debug's for that core, then the slave's through that core's window. CORE_ID reads k to every
access on core k's bus. The block, like the DTCM registers, takes one access from each bus in
the same cycle, and Requests that meet gives the outcome where the two meet on one register.

A core access to 0x8330 to 0x833F, frame stores included, waits in AC1 until every older packet
has committed, as every register-window access does, and also until its core's write buffer is
empty and every posted store has its write response, as an external load does. A read is then
made as its packet leaves AC1, ahead of the stores of its own packet. A store is made in W. When
its packet also posts an external store, the register store is kept and made in the first cycle
in which the write buffer is empty again, after that store's write response, and every younger
packet of the core waits in AC1 until then. A semaphore or doorbell access is therefore made
after every older store of its core has reached its memory or device, and a store also after
the external store of its own packet. Slave and debug accesses do not wait.

A write to DBELL[k] from either core, the slave or debug stores bit 0, and a write in cycle c
changes core k's doorbell line from cycle c + 1. A core rings core k by writing 1 to DBELL[k],
and core k clears its doorbell by writing 0. A read returns the stored bit. A ring while the bit
is still set changes nothing, so core k clears its doorbell before it looks for messages and
then takes every message that is waiting. A ring by core 1 in the cycle of core 0's clear stands
(Between the cores), so core 0 reads DBELL[0] back after its clear and clears it again while it
reads 1, unless its doorbell is a level line.

Each semaphore is free or owned by one core, and every semaphore is free after reset.

- A core read of a free semaphore returns 0x0001 and takes it for that core. A core read of an
  owned semaphore returns 0x0000, also to its owner, and changes nothing. A 32-bit core read
  takes each of its two semaphores as a 16-bit read of it would, with the even one in bits 15:0.
- A take is made in the cycle its packet leaves AC1 and becomes final when the packet commits.
  Until then it is pending, and it counts as owned by the reading core for every other rule.
- When the reading packet is flushed, or leaves W without committing (a fault or a watchpoint
  restart), its pending take is freed at the end of that cycle, so the semaphore reads free
  from the next cycle. A fault or a restart inside a test-and-set therefore never leaves a
  semaphore owned.
- A core write of any value frees the semaphore when that core owns it (pending or final), when
  it is free and when its parity is bad. A write by the other core of an owned semaphore is
  ignored.
- A slave or debug read returns 0x0000 for a free semaphore, 0x0001 for one owned by core 0
  and 0x0003 for one owned by core 1 (bit 0 owned, bit 1 the owner), with no side effect. A
  pending take reads as owned. A slave or debug write of any value frees the semaphore, a
  pending one included, and the later commit of the reading packet leaves it free.

DBELL[k] and each semaphore's state (owned, owner and pending) hold a parity bit each as
configuration entries (Configuration parity). A write stores fresh parity, and so does every
change of a semaphore's state by a take, a commit or a flush, which counts as a write of the
entry. Unlike the other entries, these are used from their stored bits rather than from the
check's flag, so bad parity acts from the cycle in which the stored bit changes.

Configuration parity
~~~~~~~~~~~~~~~~~~~~

The configuration registers of the units hold a parity bit each, which every write computes
from the written value, whether the core, the AXI slave or debug makes it. Each entry below
is one register, and its stored bits and parity bit together have an even number of ones.
Bits that a register does not hold are not stored and are not covered.

============================ ====== ============ =====================================================
Entry                        Source FE_ADDR      Outcome while its parity is bad
============================ ====== ============ =====================================================
MPU_LO, MPU_HI, MPU_EXT,     8      0x8180 to    its region denies every check that reads it, with
MPU_ATTR of region r                0x81BF       slot 10 (MPU)
ICFG[n], n below IRQ_LINES   9      0x8100 + n   line n is not offered and does not wake the core
                                                 (Interrupt controller)
DBCFG (cluster build)        9      0x8146       the doorbell line is not offered and does not wake
                                                 the core
XPAGE                        10     0x8300       a window load or store faults with slot 10 and
                                                 makes no bus access (AXI4 master)
ICCTRL                       11     0x8310       the cache acts as disabled, with the lock bit clear
                                                 (Instruction cache)
WDT_CTRL enable bit          12     0x8240       the watchdog counts as enabled (Error unit)
WDT_LOAD                     12     0x8241       a reload takes 1 (Error unit)
SCRUB_CTRL                   13     0x8320       no DTCM or ITCM scrub step starts, as after reset
SCRUB_RATE                   13     0x8321       a DTCM scrub step that starts takes the reset rate
                                                 0x0100
DBG_CTRL                     14     0x0039       acts as its reset value 0: halt-on-reset is off,
                                                 no breakpoint or watchpoint matches and the core
                                                 is not in the halt group
BPn, n 0 to 3                14     0x003A + n   breakpoint n does not match
WPn, n 0 to 1                14     0x003E + n   watchpoint n does not match
DBELL[k] (cluster build)     15     0x8332 + k   core k's doorbell line is low, so core k is not
                                                 called, and reads return the stored bit
SEM[s] (cluster build)       15     0x8338 + s   a core read returns 0x0000 and takes nothing, a
                                                 commit changes nothing, the flush of a pending
                                                 take frees it, and a write from either core, the
                                                 slave or debug frees it
============================ ====== ============ =====================================================

Each unit checks its entries all the time, whether or not anything uses them. The check of an
entry is a flag that is loaded every cycle from the stored bits and cleared by a write of the
entry, so a write takes effect with good parity in its own cycle, and an upset is seen by every
use of the entry from the cycle after the stored bit changed. In the cycle the bit changes, the
entry is used as it stands. The cluster registers are the exception, since their uses read the
stored bits and see an upset in its own cycle (Cluster registers).

An entry with bad parity is reported to the error unit once, as a kind 2 event of its source
with the register's address in FE_ADDR (bits 23:16 zero) and FE_SYND 0. The event counts in
CNT_REG, is captured when FE_STATUS is not valid and sets NMI_STATUS bit 3, which requests the
error NMI. Each unit sends one event per cycle, the lowest address first when several of its
entries wait. The entry is reported again only after its parity has been good once more, by a
write or by a second upset of the same entry, and has then turned bad. An entry written before
its turn comes is not reported.

An entry whose stored bit changes in cycle c is seen by its check in cycle c + 1 and reaches the
error unit in cycle c + 2, later by one cycle for each lower-addressed entry of the same unit
that waits before it. FE_STATUS, CNT_REG and NMI_STATUS show it from cycle c + 3, and the error
NMI is requested from that cycle. Reads return the stored value as it stands, since the parity
bit is not visible.

The debug registers are reached by register commands only, so their FE_ADDR is the register
index. BPn and WPn hold one parity bit for each part (bits 15:0 and bits 31:16 of the command
data), and the register has bad parity while either part has. A write of one part refreshes
that part's parity bit. It counts as a write of the entry only when the other part has good
parity, so a register with an upset part stays bad, and is not reported again, until that part
is written. The parity bits are reset with the registers by trst_ni. The check flags and the
events belong to the clk_i domain and are reset by rst_ni, so an entry that is still bad after
rst_ni is reported again. Halt-on-reset is taken from the stored bits and parity bit of
DBG_CTRL directly rather than from the check flag, so a bad DBG_CTRL does not halt the core in
the first cycles after rst_ni either.

The other registers of the units hold state rather than configuration (pending and running
bits, counters, captures, the watchdog count, SCRUB_ADDR and SCRUB_FIXED) and have no parity.

Vectors and exceptions
----------------------

Vectors are 8-byte code slots at vbr + 8 x slot. The slots and causes are listed in ``isa.rst``.
After reset vbr is 0. A precise exception is raised at W by the packet that consumed the
faulting item: a fetch fault by the packet whose bytes carry it, a data fault by the packet
whose operand it is, a parity fault by the packet that read the register. That packet commits
nothing, every younger packet is flushed, and the committed pointer file and repeat state are
restored before the entry. No write of the faulting packet or a younger one becomes visible.

Interrupt entry
~~~~~~~~~~~~~~~

The core takes an offered interrupt when all of these hold in one cycle:

- the offer is the NMI, or st1.INTM is clear in the state that the packets left in the pipeline
  produce;
- no entry is waiting for injection and no entry pseudo-packet is in AD or AC1;
- no NMI entry is in flight, and for a line, no entry of the same or a higher level is in flight;
- no redirect from D is in flight, and no exception or mispredict restarts the pipeline.

In the cycle it is taken, the packets in D, AD and AC1 are flushed, which have no visible effect
yet, and their pointer and repeat-state changes are undone as a mispredict in front of AC2 would
undo them. They run again after the return. The older packets in AC2 to W finish as before. A
packet makes its last register-window read in the cycle it leaves AC1 and any earlier one in the
cycles before. A packet in AC1 that has made a register-window read stays and commits, because
the read had effects. A packet in AC1 whose DTCM read has been requested is flushed with the
others when no older packet in AC2 or R reads the DTCM, and otherwise stays and commits, because
the data memory drops a requested read only together with the reads of AC2 and R. The entry keeps the slot and level of
that cycle's offer, even if the line drops later, and its return address is the oldest flushed
packet, or the packet that D would have dispatched next, after loop-back decisions. In the next
cycle the entry pseudo-packet is injected at D. It waits there only for older packets in AC2 to W
that it depends on: a serializing packet other than a register-window read (which made its access
in AC1), and a writer of reta, cfct or ssp. A hold reaches back only to the first empty stage
(instruction set, Timing), so the entry and the handler's first packets move on through AD and AC1
while older packets still wait in AC2 to W. The controller acknowledges the entry when it commits,
so an entry flushed by an older fault or mispredict is taken again later. An interrupt entry whose
frame push fails goes to slot 14 and is not acknowledged (see the instruction set, Entries and
returns). An interrupt taken while ``idle`` is in AD or AC1 returns to the ``idle``. One taken
while ``idle`` is in AC2 to W is entered after it, with the packet after ``idle`` as return
address, and the core does not sleep.

When the oldest packet in flight waits on the external data unit, the interrupt is taken at that
packet instead. This is a packet in W that waits for write-buffer space, or a packet in R that
waits for an external load while X and W are empty. The take needs only the offer and, for a
line, a clear st1.INTM in the committed state. In the cycle of the take:

- the waiting packet and every younger one are flushed, including an entry that waits for
  injection or is in flight behind it, whose interrupt stays pending and is offered again;
- the pointer and repeat state return to the committed state, as for a fault at W;
- the entry keeps the slot and level of the offer, and its return address is the waiting
  packet;
- a load answer of the waiting packet is kept at the entry's level (AXI4 master).

A packet in W that waits for space has posted and committed nothing. A packet in R waits while
one of its external reads has no answer, also in the cycle in which the last answer reaches it,
and no longer once every answer is in. A packet that has read the register window is flushed
in the same way, and its replay makes that read again. This is safe because the flush frees a
semaphore take that the read left pending (Cluster registers), and a repeated read of CYC_LO
or STALL_LO latches the high half again, so the replay gets a matching pair. The take does not
need D, which the waiting packet holds, so it adds nothing to the D-stage paths.

Latency from a line to the dispatch of the handler's first packet from D, with the handler in the
ITCM and nothing for the entry to wait for: 2 cycles of synchronizer, 1 of pending, 1 of priority,
1 to take, 1 of injection, then F0, F1, F2 and the queue, 10 cycles against the limit of 14. A
first packet that spans two fetch words adds one, and each cycle that the entry waits in D adds
one. A W that holds, for example on a DTCM bank that a store shares with DMA or with the other
store of its packet, adds nothing, except that an AC1 packet that the take keeps holds the entry in
AD until AC2 moves on. With W held three cycles of every four this added up to 2 cycles
(``make latency``). A packet waiting on the external data unit adds nothing, since the entry
flushes it. An entry taken before such a packet starts to wait is flushed with it and taken again,
which adds the cycles until X and W are empty and one of injection.

Idle and clock gating
~~~~~~~~~~~~~~~~~~~~~

After ``idle`` commits, D dispatches nothing until the controller's wake signal is high. Once
no fetch, DTCM or register-bus request of the core is open and its last trace record is out,
a clock gate at the top stops the core's clock, and core_idle_o rises in the next cycle. It
falls a cycle after the core wakes. Every other unit
(slave, error unit, interrupt controller, memories, cache, AXI master) stays on clk_i. The gate
is enabled by the wake signal, which comes from a flop on clk_i, so the first core edge after
the wake sees it. test_en_i keeps the gate open. If an interrupt is offered and may be taken it
is entered with the packet after ``idle`` as return address, otherwise execution continues
after ``idle``. A wake by a line whose priority is not above IRUN, or with INTM set, continues
after ``idle`` too.

Retirement trace
----------------

``trace_o`` reports at most one packet per cycle, in program order, from a register loaded in
the cycle the packet commits, so a record appears one cycle after its W stage.

============= ===========================================================================
Field         Meaning
============= ===========================================================================
valid         a packet retired in this cycle
pc            address of the packet's first byte (vector address for an entry)
len           packet bytes; 0 for an entry pseudo-packet
entry         the packet is an entry pseudo-packet
user          mode of the packet
fault         non-zero when the packet faulted; it then reports no writes
regs[0..11]   registers changed: index and value (40 bits, zero-extended for narrow ones)
mems[0..3]    DTCM and register-window words written: word address and data
============= ===========================================================================

Each run of a packet repeated by ``rpt`` retires as its own packet. A register whose value did
not change can appear, and two entries never name one register.

AXI4 master
-----------

The master carries instruction-cache refills, external loads and posted stores.

============= ===== ================================================================
Source        ID    Transfers
============= ===== ================================================================
cache refill  0     one 2-beat WRAP read of 64 bits per 16-byte line, from the 8-byte half
                    that holds the missed word
external load 1     single-beat read, 16 or 32 bits with size 1 or 2
write buffer  2     single-beat write, 16 or 32 bits, strobes on the written bytes
============= ===== ================================================================

AxCACHE is 0b0010 for refills and 0b0000 for the data window. AxPROT bit 0 is set for a
supervisor access and bit 2 for an instruction fetch.

- The write buffer holds four posted stores and issues them in order. Each waits for its write
  response before the next is issued.
- A call or a taken ccall whose frame lies in the external window writes it as two 32-bit
  stores, one for each even-aligned pair of frame words (reta, then cfct and st1), and ret
  reads it back as two 32-bit loads, as for any 32-bit operand in the window.
- A packet posts its external stores when it commits, up to two in one cycle, port E first.
  Each store takes its AXI address from XPAGE in that cycle, so a store posted together with an
  XPAGE write uses the previous page. A packet whose stores do not all fit waits in W and
  commits nothing until they do.
- An external load is issued only when no older packet remains in X or W and every posted
  store has received its write response. A device therefore sees a store before a younger
  load, and a load is never issued ahead of an older packet that can still fault. The
  external reads of one packet are issued one at a time, port B first, then C and D, and an
  error response ends them.
- A packet waiting in R for a load response can be flushed by an interrupt entry (Interrupt
  entry). The response is kept in the buffer entry of the entry's priority level, or of level 8
  for the error NMI, also when it reaches the core in the cycle of the flush. It is given only
  to the replay of that packet, which is the first packet of the packet's entry depth after the
  ``reti`` that ends the entry. Every other load goes to the bus, so a device is not read again
  for the load in flight and never answers the wrong load. A packet flushed before its read was
  issued keeps nothing and issues it when replayed.
- The entry depth counts committed entries less committed ``reti`` packets, modulo 16 and
  from 0 at reset, and a kept entry records the depth of its packet. A ``reti`` that returns to
  that depth arms the entry, and it stays armed until the next packet of that depth commits.
  While it is armed, a load with the packet address, word address and width of the kept one,
  under the same XPAGE with good parity, is answered from the entry one cycle after it is
  accepted, with no bus access, whichever of its packet's external reads it is. The entry is
  then empty. Every other load goes to the bus, and the commit drops the entries of its depth
  that were not taken. Entry pseudo-packets and the packets of their handlers run deeper, so
  an interrupt or fault taken after the ``reti`` and before that commit, also at the replay
  itself, leaves the entry for the replay after its own ``reti``.
- A handler that returns past the load or to other code therefore drops the answer, and the
  device has been read once for nothing. A handler that switches to another task resumed at
  the address of the flushed packet gives that task the answer, so a task switch returns
  through a packet at another address, such as a branch to the task's address.
- A new keep replaces the entry of its level and leaves the other entries alone. Only the read
  in flight is kept, so a packet with two external reads that is flushed after its first
  answer reads that word again when it is replayed. A replay flushed again while it reads the
  other word keeps that read too, at the level of the new entry, and takes both when it is
  replayed. When that level is the level of its first kept answer, the new keep replaces it,
  and its word is read again.
- A load that would go to the bus while XPAGE has bad parity (Configuration parity) makes no
  bus access and is answered as refused, one cycle after it is accepted. Its packet faults with
  slot 10 in R, as for a load error but without a kind 4 event, and the answer is never kept,
  so a replay checks XPAGE again. While XPAGE has bad parity no load is answered from a kept
  entry, so the replay's load is refused.
- A packet that would post a store while XPAGE has bad parity faults with slot 10 at W and
  posts nothing. It ranks below every other fault of the packet.
- An error response on a load faults the packet (slot 8). An error response on a refill leaves
  the line invalid and tags the bytes, so only a packet that consumes them faults (slot 7).
  An error response on a posted store counts in CNT_AXI and raises the error NMI.

Each source has one transaction on the bus at a time, and refill and load addresses alternate
when both wait. SLVERR and DECERR are errors and EXOKAY counts as OKAY. A load error is
reported to the error unit (kind 4) when its answer reaches the packet, also from a kept
entry. FE_ADDR of a load or store bus error is bits 24:1 of its AXI address. When a load
error and a store error arrive in one cycle, the store's event is taken first and the load's
in the next cycle. A refill's AxPROT bit 0 follows the mode of the fetch that missed.

Buffered stores and kept responses are lost with rst_ni, as every other clk_i state is. A
store whose write was already on the bus when reset came can still reach the device.

In the cluster build both tiles share the master. Core 1's sources take the IDs above plus 4
(4 refill, 5 load, 6 write buffer), so ID bit 2 names the core and bit 3 is 0. Every rule of
this section holds for each core's own sources, stores and loads. A core's external load waits
only for its own posted stores and its own older packets, never for the other core's write
buffer, and each core keeps its own answers of flushed loads, which only its own loads match.
The read address channel and the write address channel each take one request per cycle. When
both tiles have a request waiting on a channel, the tile that was not granted last on that
channel goes first, so the tiles alternate, and within a tile refill and load alternate as
before. Each tile keeps the write address and data of its store in registers of its own, and
the master shows one tile's pair on AW and W until both have their handshake, so the write
data follows the order of the write addresses. A response goes to the tile that ID bit 2 names,
and its error is reported to that tile's error unit.

Instruction cache
-----------------

A hit answers two cycles after the fetch request is granted, as the ITCM does, one word per cycle,
also across line boundaries. A line is installed only when both refill beats answer OKAY. Otherwise
the set stays as it was, except that entries with a code error are made invalid. A way that holds
the line is refilled in place. With the lock bit set, way 1 is replaced. Otherwise an invalid way
goes first (way 0 first), then the least recently used way. A code error reports one event per
lookup, tag before data, with the program byte address of the word, and only while the cache is
enabled. While the cache is disabled every fetch refills its line and nothing is installed. The tags
are kept, so software runs ``isync`` before enabling the cache again. An ICCTRL write applies to
lookups from the next cycle. While ICCTRL has bad parity (Configuration parity), the cache acts
exactly as disabled with the lock bit clear, whatever its stored bits, and a write of ICCTRL ends
this from the next cycle. The sweep that invalidates every tag after reset and after ``isync`` takes
ICACHE_KB x 32 cycles, and no fetch through the cache is granted meanwhile, while fetch from the
ITCM goes on. A refill in flight at ``isync`` finishes first, then its line is swept.

Fetch cancels every word the cache has granted and not yet answered when none of them is still
needed, at a restart of fetch when one of them is left without a use or the cache waits for a
refill, and when the oldest word waits for a refill while an alternate fill that reads another
line has words left (Timing in the instruction set gives the rule). Fetch takes the word answered
in the cancel cycle, may make a new request in that cycle, and requests the alternate fill words
and sequential words that the cancel dropped again. A cancelled word is not answered, and one that misses starts no
refill unless its lookup found a code error, which refetches the line without an answer. One refill
runs at a time, and a refill that has begun runs to its end and installs its line as described
above. Its missed word is answered from the first beat, and until then no fetch is granted, except
when fetch has cancelled that word or the refill was started by a cancelled lookup. Otherwise fetch
is granted beside every phase of the refill. A lookup made beside it is answered two cycles after
its grant, in grant order, when no older word waits and either of these holds:

- it hits a line outside the victim way of the set being refilled,
- it is a word of the line being refilled whose beat has arrived, the cache is enabled and every
  beat so far answered OKAY. The answer comes from the refill's data with FetchOk, also when the
  later beat has an error response and the line is not installed.

The missed word looked up again before the first beat is owed once more and is answered from that
beat, with FetchBus when the beat has an error response, and no fetch is granted until then. Any
other lookup beside the refill waits, and so does every younger word. No fetch is granted while a
word waits, and fetch is told that the oldest word waits while the missed word is owed and while any
word is still to be made again, also after the line is written until that word's second lookup, so
that fetch can cancel it there. A word that waits for an older word or for a beat of the line is
made again once that word is answered or the line's second beat has arrived. A word that misses,
finds a code error, hits the victim way of the set being refilled, or belongs to the line being
refilled while the cache is disabled or after an error response, is made again after the line is
written, and only that second lookup starts a refill. A word that waits for the line reports the
code error it finds at once, because fetch can cancel it or the line write can overwrite the entry
before it is made again, and its second lookup does not report it again. A word that waits only
behind an older word reports on its second lookup, except a tag error in the set being refilled that
no earlier lookup of the refill found, which is reported at once.

A code error reported beside the refill is held, except a tag error in the set being refilled,
which the line's tag write mends. Once the refill has ended and its waiting words have been made
again, the held error is looked up once more without an answer, and that lookup refetches the line
if the error is still there, so that a word cancelled after its report is refetched too. No fetch
is granted in the cycle of that lookup. One error is held at a time. While one is held, a word
beside the refill that finds another code error reports it on its second lookup, unless the line
write overwrites its entry, and no lookup reports the held error again.

An installed line's way becomes the most recently used of its set when the missed word is answered,
and again whenever a word of the line is answered from the refill's data. A hit in the other way of
the set beside the refill is a later use.

The line's four words are written once both beats have arrived, one in each cycle in which no lookup
is made, and its tag with the last word. While fetch is granted a word every cycle the write waits,
and the line's words are answered from the refill's data meanwhile. From the cycle in which the
grant closes because a word waits for the line, the write takes at most four cycles, and the waiting
word is looked up again in the cycle after. A pending ``isync`` closes the grant in the same way.
Reset ends a refill at once.

AXI4 slave
----------

The slave is a 32-bit port for DMA into the ITCM, the DTCM and the register window.

============================= ============================================================
AXI byte address              Target
============================= ============================================================
0x0000_0000 to ITCM - 1       core 0's ITCM, byte-addressed like the program space
0x0010_0000 to + 2 x DTCM - 1 DTCM, byte address = 0x0010_0000 + 2 x word address
0x0020_0000 to 0x0020_07FF    core 0's register window, byte address = 0x0020_0000 + 2 x
                              (word address - 0x8000)
0x0020_0800 to 0x0020_0FFF    core 1's register window, byte address = 0x0020_0800 + 2 x
                              (word address - 0x8000), cluster build
0x0040_0000 to + ITCM - 1     core 1's ITCM, byte address = 0x0040_0000 + program address,
                              cluster build
other                         DECERR
============================= ============================================================

In the default build the two ranges of core 1 answer DECERR. A window reaches its core's unit
registers and, in the cluster build, the shared DTCM and cluster registers, through that core's
register bus.

The register window reaches the unit registers from 0x8100 up. The core registers (0x8000 to
0x80FF) are reached by the core and by debug only, and a slave access there answers SLVERR,
reads zero and writes nothing. Each 16-bit half of a register-window beat is one register
access, done in address order. A half is written only when both of its strobes are set, and
a half with a single strobe writes nothing and answers SLVERR.

A 16-bit half of a DTCM beat is written only when both of its strobes are set. A single byte
strobe on either half of a DTCM or register-window beat makes the whole beat write nothing
and answer SLVERR, because the DTCM keeps no code per byte. A DTCM read beat reads both words
of its pair, so a narrow read answers SLVERR when either word is uncorrectable. A
register-window read beat reads only the registers under its byte lanes, the lower address
first.

INCR, WRAP and FIXED bursts of up to 256 beats are accepted, one beat per cycle while the banks
are free. A FIXED burst repeats its one address and a WRAP burst of 2, 4, 8 or 16 beats wraps at
its total size. A burst whose beat size is above 4 bytes, or a WRAP burst of another length or
with an unaligned start, answers SLVERR for every beat and touches no memory. A beat outside the
target of the burst's first beat answers DECERR and touches nothing, and the other beats are
served. A burst whose first beat is unmapped answers DECERR on every beat, even when its size or
shape is not served, and a burst of the reserved type 0b11 answers SLVERR on every beat and
touches no memory. The write response is the highest code among the burst's beats, DECERR above
SLVERR above OKAY. Write strobes are used as given, and WLAST is not checked because AWLEN ends
the burst. AxCACHE and AxPROT are ignored, and every slave access has supervisor rights. Reads
and writes are served in order of acceptance, one transaction at a time per direction, and
responses keep the request's ID. The read and write channels work at the same time. Against the
cores each beat waits at most as long as the starvation bound of the memory (8 cycles, see
Requests that meet), and a register access waits while the core of its window uses that core's
register bus. A 32-bit beat to the DTCM writes an even and an odd bank in one cycle. A partial
write to the ITCM is a read, merge, encode and write, and a partial write over an uncorrectable
ITCM word writes nothing and answers SLVERR. A DMA read of a word with an uncorrectable error
returns SLVERR and counts the error (kind 6). The slave holds its ready signals low while the
clk_i domain is in reset.

JTAG
----

The TAP follows IEEE 1149.1 with a 5-bit instruction register, which Test-Logic-Reset and
trst_ni set to IDCODE. Capture-IR loads 0b00001. TDO changes on the falling edge of TCK, and
``tdo_oe_o`` is high only in Shift-IR and Shift-DR. Every code not listed selects BYPASS.

trst_ni resets the TAP and the TCK side of the debug crossing directly, without a
synchronizer, so the TAP follows TMS from the first rising edge of TCK after the release. The
host must hold TCK low from before the release until at least 50 ns after it (half of the
shortest TCK period), because the recovery and removal of this reset are not timed.

============ ======== =====================================================================
Instruction  Code     Data register
============ ======== =====================================================================
IDCODE       0x01     32-bit identification (reset instruction)
DEBUG        0x08     41-bit debug command register (of core 0 in the cluster build)
DEBUG1       0x09     41-bit debug command register of core 1 (cluster build only)
BYPASS       0x1F     1 bit, captures 0
============ ======== =====================================================================

The IDCODE is 0x10D5_F001: version 1, part number 0x0D5F and a manufacturer field of zero
(JEDEC bank 0, ID 0). No manufacturer owns that code, so the field identifies no company.

The debug command register is {op[2:0], addr[21:0], data[15:0]} with op 0 nop, 1 halt,
2 resume, 3 step, 4 read register (addr = index), 5 write register, 6 read memory, 7 write
memory. Capture-DR loads {status[2:0], 22'b0, data[15:0]} of the previous command with status
0 done, 1 busy, 2 error, 3 core in reset, 4 not halted. The data field holds the value read by
a read that answered 0 and is zero after every other command. Update-DR starts the command,
which crosses to clk_i through a four-phase handshake, and the status reads busy until its
result has crossed back. A nop starts nothing, so the host polls with nops, and a command
shifted in while the previous one is busy is ignored.

In the cluster build DEBUG selects core 0 and DEBUG1 core 1, and the IDCODE is the same as in
the default build, where code 0x09 selects BYPASS. Each of the two registers has the format
above and captures the status and data of the last command started from it. One crossing
carries the commands of both registers, each with its core number, and one command at a time.
While a command of either register is busy, Capture-DR of either register loads status busy,
and a command shifted into either is ignored. A command acts on the selected core and its tile:
run control and register commands on that core, and memory commands on its ITCM, the shared
DTCM and its register window (the unit registers of its tile and the shared registers).
A command that rst_ni cuts, or that starts while commands answer "core in reset" at once
(Resets), ends with status 3 in the register it was started from, and the other register keeps
its last result.

Memory access works at any time. For memory, addr bit 21 selects the program space (byte
address in bits 20:0, 16-bit access) over the data space (word address in bits 15:0, bits 20:16
zero). Debug reaches the memories ahead of DMA and the register window as the AXI slave does.

=============================== ==============================================================
Memory command address          Access
=============================== ==============================================================
data 0x0000 to DTCM - 1         DTCM word
data 0x8100 to 0x83FF           unit register, supervisor access
program, even, below ITCM       the 16-bit half of the ITCM word at that byte address
                                (bytes in little-endian order)
anything else                   error, no access
=============================== ==============================================================

The external program space, the external data window and the core registers (0x8000 to 0x80FF)
are not reached by memory commands, and the core registers are read and written by register
commands. A DTCM read answers error when either word of its even and odd pair is
uncorrectable, as a narrow slave read does, and the error is counted as kind 6. An ITCM write
is a read, merge, encode and write in the ITCM, and over an uncorrectable word it writes
nothing and answers error.

Register access needs the core halted, and a register command while the core runs answers 4
and does nothing. Bits 5:0 of addr are the index and bits 7:6 the part: 0 bits 15:0, 1 bits
31:16, 2 bits 39:32. Part 3 answers error. A register the core refuses answers error. Only the
debug port reaches indices 0x39 to 0x3F, and an instruction that names them is illegal.

========= ======== ====================================================================
Index     Name     Fields
========= ======== ====================================================================
0x39      DBG_CTRL bit 0 halt-on-reset, bits 4:1 BP0 to BP3 enable, bits 6:5 WP0 and WP1
                   enable, bit 7 halt group (cluster build only)
0x3A + n  BPn      bits 23:0 program byte address
0x3E + n  WPn      bits 15:0 data word address, bits 31:16 mask (a set bit leaves that
                   address bit out of the compare)
========= ======== ====================================================================

Bits that these registers do not hold read as zero and ignore writes. The registers are reset
by trst_ni only and keep their values through rst_ni, so halt-on-reset acts at the next reset.
They hold parity bits as configuration registers (see Configuration parity).

Run control
~~~~~~~~~~~

Halt, resume and step answer 0 when the core takes the request and error when it refuses it.
Register commands need the halted core, and ``halted_o`` is high exactly while the core is
halted. The debug counters (0x8280) and the watchdog stop while ``halted_o`` is high. STALL
counts every cycle in which a packet waits in D, also while a halt drains the pipeline.

=========== ================================= ================================================
Command     Core state                        Outcome
=========== ================================= ================================================
halt        running                           D dispatches no further program packet, and the
                                              command answers once every older packet has
                                              left W (committed or taken as a fault)
halt        halted                            answers at once
resume      halted                            answers at once, the core runs from the next
                                              packet
resume      running                           answers at once and does nothing
resume      halting on a breakpoint, a        waits until the core has halted, then resumes
            watchpoint or halt-on-reset
step        halted                            one program packet is dispatched and commits,
                                              the core halts again, then the command answers
step        halted in idle                    error, the core stays halted and asleep
step        running                           error
=========== ================================= ================================================

We follow these rules for what a halt and a step see:

- A packet is what the trace retires. Each run of a packet repeated by ``rpt`` is one step, and
  so are the packet that starts a repeat, a taken branch and the last packet of a block-repeat
  body with its loop-back.
- An entry is never split from its cause. When the stepped or last packet faults or traps, its
  entry runs too, and the core halts before the first packet of the handler. An entry that was
  already waiting in D when the halt came also runs first.
- No interrupt is taken from the cycle a halt request arrives, while the core is halted and
  during a step. Offered interrupts stay pending in the controller and are taken after a resume.
- A halt while the core sleeps in idle halts at once, with idle committed. A resume lets the
  core sleep again until a wake. A wake while halted ends the sleep, and the core continues after
  idle when it is resumed or stepped.
- Halt-on-reset halts before the first packet after every release of rst_ni, also before
  ``fetch_en_i`` rises.

A breakpoint matches when the program packet waiting in D starts at its address. The core
halts before that packet, with nothing of it committed. Every run of an ``rpt`` packet and every
pass through the end of a block-repeat body matches again. The first program packet after a
resume or a step passes its breakpoints and watchpoints, so the core does not stop again on the
packet where it halted. A breakpoint packet on a path that an older branch or exception leaves
does not halt the core. Entries do not match.

A watchpoint matches a packet when a data word that the packet reads or writes equals WPn in
the bits that the mask leaves in the compare. Reads and writes match alike, every operand of a
dual MAC takes part, and a pair access matches on either of its words. Entry frame pushes are
not watched, and neither is the frame address of a ``ccall`` that falls through, which writes
nothing. The matching packet reaches W, commits nothing and restarts, and the core halts
with it as the next packet. A packet that also faults or traps is taken as a fault. Note that a
register-window read of another unit and an external load of the watched packet are made
before it reaches W, so they are made again when the packet runs.

In the cluster build, DBG_CTRL bit 7 puts its core in the halt group. The bit exists only with
CORES = 2 and is covered by the parity of DBG_CTRL. A grouped core leads the group when it halts
for a cause of its own:

- a halt command,
- a breakpoint,
- a watchpoint,
- a step,
- halt-on-reset after rst_ni.

When the leader's halted_o rises in cycle c while the other core is in the group and runs, the
other core takes a halt request in cycle c + 1 and dispatches no program packet from cycle c + 2
on. It then halts as for a halt command, and its halted_o rises once its older packets have left
W. A core halted this way does not lead, so it does not act back on the first core. Writing bit
7 while the core is halted for a cause of its own makes it a leader at once, so the other
grouped core halts if it runs. A core that is already halted or halting is left as it is. Each core resumes and steps
on its own command only, so a resume of one core leaves the other halted, and a step of a
grouped core halts the other core again if it runs.

Register commands read the committed value. A write replaces one part and reaches every copy
of the register (speculative and committed, with fresh parity) before the next packet. Bits
that a register does not hold read as zero and ignore writes, for example part 2 of a 16-bit
register. A write of st1 refetches the next packet under the new mode. An index without a
register (0x2B to 0x2F) answers error, and so does a write of rptc, which reads normally.

Resets
------

================== =====================================================================
Reset              Effect
================== =====================================================================
rst_ni             whole clk_i domain: core state, queues, buffers, controllers,
                   counters. Memories keep their contents. The cache invalidates every
                   tag in a sweep after reset before its first fetch. While rst_ni is
                   low or its synchronized release is pending, the AXI slave holds its
                   ready signals, BVALID and RVALID low, the master drives no valid,
                   and a debug command completes with status "core in reset". The
                   debug registers at indices 0x39 to 0x3F are kept.
rst_ni during a    the command completes with status "core in reset" unless the clk_i
debug command      side had already sent its result back. A write that a memory had
                   accepted is kept, and nothing else is done. Commands answer
                   "core in reset" at once from the assertion of rst_ni until the clk_i
                   side has reported its reset to the TCK side, about four TCK cycles
                   after the release with both clocks running.
trst_ni            the TAP, the TCK side of the crossing and the debug registers at
                   indices 0x39 to 0x3F, so it must be asserted at power-up while
                   clk_i runs.
trst_ni during a   the TCK side is idle at once. A command whose request has reached
debug command      the clk_i side runs to its end and its result is dropped, and one
                   whose request has not is never run, so no access is half done.
================== =====================================================================

Both resets are asserted asynchronously. When rst_ni falls, the memory enables, the AXI signals
named above, reset_req_o and the reset report to the debug crossing drop at once. The rest of the
clk_i domain takes the reset at the next rising edge of clk_i, so clk_i must run while rst_ni is
low, and a pulse shorter than a clk_i period is held until that edge. core_idle_o, halted_o,
err_nmi_o and trace_o follow the domain, so they can still change at that edge, and trace_o can
report a packet that retires there. rst_ni is released through a synchronizer on clk_i, and
every part leaves reset at the second rising edge after rst_ni rises. A memory write that is
presented when rst_ni falls is made with its own address and data or is lost, and no other word
of the ITCM, the DTCM or the cache changes. A write that the reset cuts
at the edge can leave its own word with a bad code, which a read or the scrubber reports. The
TAP and the TCK side of the crossing take trst_ni directly, as described under JTAG. The debug
registers take both its assertion and its release through a synchronizer on clk_i. They clear at
the second rising edge of clk_i after trst_ni falls, together with their parity bits, and leave
reset at the fourth edge after it rises. A pulse shorter than a clk_i period is held until clk_i
samples it, and clk_i must run for the registers to clear. A register command that rst_ni cuts
writes its register whole or not at all. The first fetch after reset is from the value of
boot_addr_i in the first cycle after the release in which fetch_en_i is high.

Requests that meet
------------------

=============================================== ===================================================
Case                                            Outcome
=============================================== ===================================================
core read and DMA write of one DTCM word,       the order is free. A read that wins the bank
same cycle                                      returns the old word and one that loses returns
                                                the new word, never a mix
correction write-back and any newer write to    the write-back is cancelled. Every write is
the word (store, DMA, debug, scrubber)          compared from the cycle of the SRAM read on
two stores of one packet to one bank            W takes two cycles, the first instruction's store
                                                first, so the second's value is kept for one word
core store and DMA write of one word, same      the core store is written first and DMA after it,
cycle                                           so the DMA value is kept. A DMA write waits while
                                                a store in W uses a bank that the write needs. A
                                                forced write (below) does not wait, and a store in
                                                W to one of its words counts as written just
                                                before it and is not written again
DMA or debug against the core on a bank         the core wins. A request that has waited 8 cycles
                                                is forced and takes the bank ahead of the core.
                                                Core and scrubber reads of every bank wait in a
                                                forced cycle and in the cycle after a request
                                                has waited 7 cycles, so a request kept off its
                                                bank only by core reads is taken in that cycle.
                                                W, when it has a store, writes nothing in a
                                                forced cycle and holds one cycle more, also
                                                within a split. When such a
                                                debug access goes ahead of a waiting DMA
                                                request, the DMA request takes the bank in the
                                                next cycle, so the AC1 read and W wait two
                                                cycles. A forced read needs room in the error
                                                event queue only for the reads under way in the
                                                cycle before, so errors from core reads never
                                                delay it past the bound
DMA against fetch on the ITCM                   fetch wins, with the same starvation bound
alternate-path fill against sequential fetch    the fill goes first
debug against DMA                               debug first. A DMA request that loses holds and is
                                                taken after the debug access. Debug makes one
                                                access per command. The starvation count runs
                                                from the first cycle that either request waits
                                                and does not restart when debug is taken ahead of
                                                DMA. A debug access waits at most 8 cycles, and a
                                                DMA request at most 8 cycles plus the debug
                                                access (9 cycles on the DTCM, plus the read,
                                                merge and write of a debug write on the ITCM)
slave read and write bursts on one word         the order is free. The read returns the old or
                                                the new word, never a mix
slave read and write channels on one memory or  they alternate, and a waiting request keeps the
the register bus                                port until it is taken
core, debug and slave on a core's register bus, the core goes first, then debug, then the slave.
same cycle                                      An access that waits holds its request
debug command and release of rst_ni             the order is free. A command whose Update-DR
                                                meets the report of the reset completes either
                                                with "core in reset" and no access or with its
                                                normal result
core load after an older store to one word      the load waits until the store is written
external load after an older posted store       the load waits for the store's write response
DMA write into ITCM words already queued        the queued bytes stay old until a redirect outside
                                                the queue or ``isync``; software runs ``isync``
                                                after loading code
MPU write and fetch words already queued        the queued words keep the check of the old map
                                                until ``isync``; software runs ``isync`` after
                                                changing a program region
write of 1 to an IPEND bit (or DBPEND) and a    the edge wins and the pending bit stays set
rising edge of the line (or doorbell), same
cycle
entry acknowledge and a rising edge of the      the edge wins, the bit stays set and the line is
same edge line, same cycle                      offered again once its priority is above IRUN
controller register write, acknowledge or       the offer is empty in the next cycle and is then
``reti``, and an offer                          computed from the new state
core and slave write to the controller, same    the core goes first, as on the whole register bus
cycle
halt request or breakpoint and an interrupt     the halt goes first and the interrupt stays
offer, same cycle                               pending
watchpoint and fault of one packet              the fault is taken and the watchpoint is not
write of a configuration register and its       the write wins. Its value and fresh parity are
upset, same cycle                               stored, and nothing is reported
write of a configuration register and its own   the event is sent, and the entry is good from
event, same cycle                               the next cycle
=============================================== ===================================================

Between the cores
~~~~~~~~~~~~~~~~~

In the cluster build the DTCM has the three read ports and two write ports once for each core.
Within a core the arbiter keeps the order of the default build, and the memory RAW check (a load
after an older store to one word) stays within each core. Between the cores these rules hold:

- Each core performs its DTCM reads in AC1 in program order and writes its DTCM stores in W in
  program order.
- A store becomes visible to the other core in the cycle it is written in W. Every read of that
  word granted in a later cycle returns the new word.
- A core's read is performed in AC1, before its own older stores are written in W, so a store
  followed by a load on one core is not ordered against the other core.
- A register-window access waits in AC1 until every older packet has committed, and younger
  packets wait in D until it has committed, so it orders the DTCM accesses of its core. A
  cluster register access also waits for the core's posted external stores (Cluster registers),
  so a semaphore or doorbell access orders every memory access of its core, external stores
  included.
- An external store is posted after its packet commits, and the other core's external loads
  are not ordered with it. It is known to have reached its device only once a later cluster
  register access of the storing core has been made.

Message passing through a flag works. Core 0 writes the data and then the flag, and core 1
reads the flag until it is set and then the data, in separate packets::

    core 0                               core 1
    st t1, *(#0x1000)    ; data          wait: ld *(#0x1001), t0   ; flag
    st #1, *(#0x1001)    ; flag                bcc.z t0, wait
                                               ld *(#0x1000), t1   ; new data

The data store is written before the flag store, and the read of the data is granted after the
read that found the flag set, so core 1 reads the new data. Two reads of one packet are granted
in either order, so the flag and the data must not be read by one packet.

A store followed by a load on each core can read old values on both. Each load below can be
granted before either store is written, so both cores can end with t0 = 0::

    core 0                               core 1
    st #1, *(#0x1000)    ; x             st #1, *(#0x1002)         ; y
    ld *(#0x1002), t0    ; y             ld *(#0x1000), t0         ; x

A register-window access between the store and the load (a read of CORE_ID, for example) makes
the load wait until the store is written, and then at least one core reads 1.

A semaphore orders external memory. Core 0 stores a record to external memory under SEM0 and
releases it. The release waits until the store has its write response, so core 1, which takes
SEM0 after the release, loads the new record::

    core 0                               core 1
    take: ld *(#0x8338), t0              take: ld *(#0x8338), t0
          bcc.z t0, take                       bcc.z t0, take
          st a0, *(#0xC010)  ; record          ld *(#0xC010), a1   ; new record
          st t0, *(#0x8338)  ; release         st t0, *(#0x8338)

A doorbell orders a message in the same way. The ring waits for the sender's stores, and the
receiver clears its doorbell before it reads the message, so a message rung in the cycle of the
clear is still found (below).

=============================================== ===================================================
Case (cluster build)                            Outcome
=============================================== ===================================================
reads of both cores on one bank, same cycle     the core that the favoured bit of the bank's pair
                                                names is granted, and the other core's read holds
                                                its AC1. Contending reads alternate
favoured bit                                    one flop per even and odd bank pair, naming core 0
                                                after reset. It decides every contest between the
                                                cores on either bank of its pair, and passes to
                                                the other core in every cycle in which the
                                                favoured core wins either bank of the pair against
                                                a request of the other core
a core read and a store in W of the other core  the store goes first and the read holds its AC1,
on one bank                                     unless the read is forced. On one word a read that
                                                loses returns the new word and a forced read the
                                                old word, never a mix
stores in W of both cores on one bank, also on  the favoured core's store is written first and the
one word                                        other core's store in a later cycle, so on one
                                                word the other core's value stands. A store that
                                                loses holds its own core's W
forcing of a core read                          every cycle in which the read loses to the other
                                                core, to a read or a store, counts. Cycles lost to
                                                its own core's stores or to DMA and debug neither
                                                count nor restart the count. After 2 counted
                                                cycles the read is forced and takes its bank ahead
                                                of the other core's reads and stores, and the
                                                other core's request on that bank holds for the
                                                cycle. A forced read still gives way to its own
                                                core's stores and to a forced DMA or debug request
                                                and stays forced until granted. So with DMA and
                                                debug idle a core read or store waits at most 2
                                                cycles on the other core
32-bit read or store (an even and an odd word)  granted both banks of its pair in one cycle or
against any requester                           neither, against its own core, the other core, DMA
                                                and debug alike, so no core sees half of the
                                                other core's 32-bit store
DMA or debug against both cores                 as against one core (above), with the reads and W
                                                stores of both cores: the cores win until a
                                                request has waited 8 cycles, and then the request
                                                is forced ahead of both. The reads of both cores
                                                and the scrubber wait and both W stages hold as
                                                the rule above gives for one core, and a DMA
                                                write waits for a store in W of either core
correction write-back and a write of either     the write-back is cancelled. Every write of both
core, DMA, debug or the scrubber to the word    cores, DMA, debug and the scrubber is compared with
                                                the reads held in AC2 and R of both cores
both cores read one free semaphore, same cycle  core 0 reads 0x0001 and takes it, and core 1 reads
                                                0x0000. Every core read of a cycle sees the stored
                                                state with the takes of the lower-numbered core in
                                                that cycle
a core read of a semaphore and a release,       the read goes first and sees the state from before
flush, commit or write of it, same cycle        the cycle, and the releases, flushes and writes of
                                                the cycle apply after it. So a read that meets the
                                                owner's release or the flush of a pending take
                                                reads 0x0000, and the semaphore is free from the
                                                next cycle
a core take and a write of the other core on    the take counts as owned, so the write is ignored
one semaphore, same cycle
a core take and a slave or debug write on one   the read returns 0x0001, and the write frees the
semaphore, same cycle                           semaphore after it. It stays free when the reading
                                                packet commits
two writes of one DBELL[k], same cycle          they apply in the order core 0, core 1, the slave
                                                or debug on core 0's bus, the slave or debug on
                                                core 1's bus, and the last stands. So a slave or
                                                debug write stands over a core write, and of two
                                                writes of one kind the one on core 1's bus stands
a ring of DBELL[k] and core k's clear, same     core 1's write stands. For DBELL[1] the clear
cycle                                           stands and the line does not rise, and the ring's
                                                message is still found, because core 1 reads its
                                                messages after its clear. For DBELL[0] the ring
                                                stands and the bit stays set, and core 0 finds it
                                                by reading DBELL[0] back after its clear (Cluster
                                                registers)
two writes through both register buses to one   the write on core 1's bus stands
DTCM register, same cycle
both tiles' requests on one AXI channel, same   the tile not granted last on that channel goes
cycle                                           first (AXI4 master)
=============================================== ===================================================
