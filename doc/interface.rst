.. ---------------------------------------------------------------------------
.. interface.rst : ports, registers, descriptors and records
.. ---------------------------------------------------------------------------

=====================================
Temagami-FEC interface specification
=====================================

1. Overview
===========

Temagami-FEC is a polar decoder and encoder for 5G NR control channels. Firmware
places 64-byte descriptors in two rings in system memory, the block fetches them
over its AXI4 master, reads the 8-bit channel LLRs that the demapper wrote, decodes
or encodes, and writes one 32-byte completion record per descriptor into a
completion ring. Registers are reached over APB4, and one level interrupt reports
records, drained rings and errors.

The block has one clock and one reset. Everything in this document is what is seen
at the ports, so a testbench can check the block from it alone. Number formats and
algorithms that decide bit-exact results are given in the architecture document
(*Temagami-FEC architecture*), sections 3 to 7.

2. Ports
========

2.1 Port list
-------------

The top-level module is ``tmg_top``. Its ports are listed in the following table.
The AXI address width is the parameter ``ADDR_WIDTH`` (default 40, at most 40). Addresses
are 40 bits inside the block, and a narrower port drops the upper bits.

=====================  =====  ==========  ==================================================
Port                   Dir    Width       Description
=====================  =====  ==========  ==================================================
``clk``                in     1           Clock, 491.52 MHz
``rst_n``              in     1           Synchronous reset, active low
``s_apb_psel``         in     1           APB select
``s_apb_penable``      in     1           APB enable
``s_apb_pwrite``       in     1           APB write
``s_apb_paddr``        in     12          APB byte address
``s_apb_pwdata``       in     32          APB write data
``s_apb_pstrb``        in     4           APB write strobes
``s_apb_pprot``        in     3           APB protection (not checked)
``s_apb_prdata``       out    32          APB read data
``s_apb_pready``       out    1           APB ready
``s_apb_pslverr``      out    1           APB error
``m_axi_awid``         out    4           Write ID, always 0
``m_axi_awaddr``       out    ADDR_WIDTH  Write address
``m_axi_awlen``        out    8           Burst length minus one, at most 15
``m_axi_awsize``       out    3           Always 4 (16 bytes)
``m_axi_awburst``      out    2           Always INCR
``m_axi_awlock``       out    1           Always 0
``m_axi_awcache``      out    4           Always 4'b0011
``m_axi_awprot``       out    3           Always 3'b000
``m_axi_awqos``        out    4           Always 0
``m_axi_awvalid``      out    1
``m_axi_awready``      in     1
``m_axi_wdata``        out    128
``m_axi_wstrb``        out    16
``m_axi_wlast``        out    1
``m_axi_wvalid``       out    1
``m_axi_wready``       in     1
``m_axi_bid``          in     4           Ignored
``m_axi_bresp``        in     2
``m_axi_bvalid``       in     1
``m_axi_bready``       out    1
``m_axi_arid``         out    4           Read ID, always 0
``m_axi_araddr``       out    ADDR_WIDTH  Read address
``m_axi_arlen``        out    8           At most 15
``m_axi_arsize``       out    3           Always 4
``m_axi_arburst``      out    2           Always INCR
``m_axi_arlock``       out    1           Always 0
``m_axi_arcache``      out    4           Always 4'b0011
``m_axi_arprot``       out    3           Always 3'b000
``m_axi_arqos``        out    4           Always 0
``m_axi_arvalid``      out    1
``m_axi_arready``      in     1
``m_axi_rid``          in     4           Ignored
``m_axi_rdata``        in     128
``m_axi_rresp``        in     2
``m_axi_rlast``        in     1
``m_axi_rvalid``       in     1
``m_axi_rready``       out    1
``irq``                out    1           Level interrupt
=====================  =====  ==========  ==================================================

2.2 Reset
---------

``rst_n`` is sampled on the rising edge of ``clk`` and resets every control register
of the block. From the first edge that samples ``rst_n`` low until the first edge that
samples it high, ``s_apb_pready`` is low and every AXI ``VALID`` output and every AXI
``READY`` output is low, so no port accepts or offers a transfer. These outputs are
registered, so in the cycle before that first edge they may still show the state from
before the reset. ``irq`` is low in every cycle in which ``rst_n`` is low. An APB access
whose setup phase is the first cycle after ``rst_n`` rises completes normally, with the
reset values of section 3. A transfer whose access phase is held through the reset by the
low ``s_apb_pready`` completes in the first cycle after it, a read returning the reset
value and a write taking effect then.

``rst_n`` is also the reset of the attached AXI interconnect and memory. No response
to a request issued before a reset reaches the block after it, and the block does not
expect one. The block has one clock domain, so no domain is reset alone. Datapath
storage (LLR arrays, messages, tables) is not reset, and no output depends on its
contents before they are written.

2.3 APB4 slave
--------------

Every register is 32 bits wide at a word address. The slave has no wait states, and
``s_apb_pready`` is high in every cycle once reset has ended. ``PPROT`` is not checked.
A read returns the value that the register holds in the setup phase of the transfer. A
write takes effect at the end of its access phase, so a read whose setup phase follows it
sees the new value.

``PSTRB`` selects the bytes written. A bit of a read-write, W1C or W1S field is written
only when the strobe of its byte is set, and a write with ``PSTRB`` of zero changes
nothing. A WC register is cleared by a write with any strobe set.
``s_apb_pslverr`` is raised in the access phase in the following cases, and the write is
then ignored:

* the address is not in the register map (a read returns 0),
* the address is not word aligned (``paddr[1:0]`` not zero),
* a ``BASE_LO``, ``BASE_HI`` or ``SIZE`` register is written while its ring is active
  (section 3.5), whatever the strobes,
* a ``SIZE`` value outside 2 to 1024, or a ``PI`` or ``CQ_CI`` value not below the
  ring's size, is written with at least one strobe set. The value checked is the
  whole 32-bit word after the strobes are applied, reserved bits included (a ``SIZE``
  write of 0x00010002 is refused).

A write to a read-only register is ignored without an error. Reserved bits read 0
and ignore writes.

2.4 AXI4 master
---------------

All reads use ARID 0 and all writes AWID 0. Bursts are INCR with 16-byte beats, at
most 16 beats long, aligned to 16 bytes, and never cross a 4 KB boundary. At most 8
read bursts are in flight, and at most 8 write bursts are issued without their response.
``m_axi_rready`` and ``m_axi_bready`` are high in every cycle once reset has ended,
because a read is only issued when its destination has room for all of its beats. Each
channel can carry one beat per cycle when the slave allows. Write data follows the write
addresses in order, and the first beat of a burst is sent only after its address has been
accepted. A descriptor is read as one burst of 4 beats.

A response of ``SLVERR`` or ``DECERR`` ends the job that caused it, with the status
code of section 6.2, and the data of an error beat is discarded. ``EXOKAY`` is taken as
``OKAY``, and ``m_axi_rid`` and ``m_axi_bid`` are ignored. The block never issues
exclusive or locked accesses.

2.5 Interrupt
-------------

``irq`` is the OR of the bits of ``IRQ_STATUS`` that are set in ``IRQ_ENABLE``. It is
a level signal from a register, so it follows a change of either register by one cycle,
and it is low in reset.

3. Registers
============

3.1 Register map
----------------

The registers are listed in the following table. Access types: RW read-write, RO
read-only, W1C write 1 to clear, W1S write 1 to set (reads 0), WC read-only, cleared by any
write.

=========  ================  ======  ===========  ==========================================
Address    Name              Access  Reset        Description
=========  ================  ======  ===========  ==========================================
0x000      ``ID``            RO      0x544D4701   Block identifier and version
0x004      ``CTRL``          RW      0            Ring enables and abort requests
0x008      ``STATUS``        RO      0            Ring and block state
0x00C      ``IRQ_STATUS``    W1C     0            Pending interrupt causes
0x010      ``IRQ_ENABLE``    RW      0            Interrupt enables
0x014      ``SCL_EN``        RW      0x3          SCL engine enables (section 3.8)
0x020      ``HP_BASE_LO``    RW      0            High-priority ring base [31:6], bits 5:0 read 0
0x024      ``HP_BASE_HI``    RW      0            High-priority ring base [39:32] in bits 7:0
0x028      ``HP_SIZE``       RW      0            Entries, 2 to 1024 (0: not set up)
0x02C      ``HP_PI``         RW      0            Producer index (written by firmware)
0x030      ``HP_CI``         RO      0            Consumer index (written by the block)
0x040      ``NP_BASE_LO``    RW      0            Normal ring base [31:6]
0x044      ``NP_BASE_HI``    RW      0            Normal ring base [39:32]
0x048      ``NP_SIZE``       RW      0            Entries, 2 to 1024
0x04C      ``NP_PI``         RW      0            Producer index
0x050      ``NP_CI``         RO      0            Consumer index
0x060      ``CQ_BASE_LO``    RW      0            Completion ring base [31:5], bits 4:0 read 0
0x064      ``CQ_BASE_HI``    RW      0            Completion ring base [39:32]
0x068      ``CQ_SIZE``       RW      0            Entries, 2 to 1024
0x06C      ``CQ_PI``         RO      0            Next record slot (written by the block)
0x070      ``CQ_CI``         RW      0            Consumer index (written by firmware)
0x080      ``BP_SHIFT``      RW      0            BP input shift, bits 1:0 (section 3.6)
0x084      ``BP_STABLE``     RW      2            ``STABLE_ITERS``, bits 5:0
0x088      ``BP_OSC``        RW      2            ``OSC_REPEATS``, bits 5:0
0x08C      ``BP_NOPROG``     RW      5            ``NO_PROGRESS_ITERS``, bits 5:0
0x090      ``WDOG_BP``       RW      0x02000      BP watchdog limit in cycles, bits 19:0
0x094      ``WDOG_SCL``      RW      0x02000      SCL watchdog limit in cycles, bits 19:0
0x098      ``WDOG_UCI``      RW      0x10000      UCI watchdog limit in cycles, bits 19:0
0x0A0      ``ECC_CORR``      WC      0            Corrected errors, saturating 32-bit count
0x0A4      ``ECC_UNCORR``    WC      0            Uncorrectable errors, saturating count
0x0A8      ``ECC_FIRST``     RO      0            First error capture (section 3.7), bit 31 W1C
0x0AC      ``ECC_INJECT``    RW      0            Error injection (section 3.7)
0x0B0      ``INTERNAL_ERR``  WC      0            Final CRC recheck mismatches, saturating
0x0B4      ``WDOG_EXP``      WC      0            Engine watchdog expiries, saturating
0x0C0      ``BP_AMP``        RW      0x2          BP list-mode perturbation amplitude (section 3.9)
0x0C4      ``BP_SEED``       RW      0xACE1       BP list-mode generator seed (section 3.9)
0x0C8      ``BP_GATE``       RW      0x30004      Gate of an extra BP attempt (section 3.9)
0x0D0      ``QUANT_M``       RW      0x4          Target magnitude M of the adaptive mode (section 3.10)
=========  ================  ======  ===========  ==========================================

Registers from 0x080 up belong to the BP engine, the watchdogs and the error unit.
Section 9 of this document lists which of them the current build implements.

3.2 CTRL
--------

The fields of ``CTRL`` are given in the following table.

=====  ============  ======  ====================================================
Bit    Field         Access  Description
=====  ============  ======  ====================================================
0      ``HP_EN``     RW      High-priority ring enabled
1      ``NP_EN``     RW      Normal ring enabled
8      ``HP_ABORT``  W1S     Start abort-and-drain of the high-priority ring
9      ``NP_ABORT``  W1S     Start abort-and-drain of the normal ring
=====  ============  ======  ====================================================

The enable bits are written only with ``PSTRB[0]`` set and the abort bits only with
``PSTRB[1]`` set. Writing 1 to an abort bit clears the ring's enable bit at the end of
the access phase and starts the drain (section 5.6). A write that sets an abort bit and
the same ring's enable bit leaves the ring disabled and aborting. While a ring is
aborting, writes to its enable bit are ignored, and a second abort request has no further
effect. Setting an enable bit clears the ring's drained bit.

3.3 STATUS
----------

The fields of ``STATUS`` are given in the following table.

=====  ===============  ============================================================
Bit    Field            Description
=====  ===============  ============================================================
0      ``HP_BUSY``      The high-priority ring has descriptors whose read has completed
                        and whose record has not been written
1      ``NP_BUSY``      The same for the normal ring
2      ``HP_DRAINED``   Abort of the high-priority ring has completed
3      ``NP_DRAINED``   Abort of the normal ring has completed
4      ``HALTED``       Both rings are halted after a completion-write error
5      ``FATAL``        A completion record could not be written
6      ``CQ_FULL``      The completion ring is full and the writer waits
7      ``HP_ABORTING``  Abort of the high-priority ring is in progress
8      ``NP_ABORTING``  Abort of the normal ring is in progress
=====  ===============  ============================================================

``HALTED`` and ``FATAL`` are set together and cleared only by reset.

A descriptor is counted in ``xx_BUSY`` when the block takes it from its read buffer. A
``STATUS`` read whose setup phase is 5 cycles after the last beat of the descriptor read is
the first that can see it. The four read streams of the block (the two descriptor rings,
LLR reads and UCI payload reads) share the buffer and are served in turn, so the bit is set
at most 17 cycles after that beat. While the field checks still hold the ring's previous
descriptor, the new one is taken later, but the bit is then already set. Only the data of a
scan read that a ring set-up cancelled (section 5.3) can delay the bit further, by at most
4 cycles for each of its beats that the buffer still holds.

3.4 IRQ_STATUS and IRQ_ENABLE
-----------------------------

Both registers have the bits in the following table.

=====  ===============  ==============================================================
Bit    Field            Set when
=====  ===============  ==============================================================
0      ``RECORD``       A completion record is visible (after its phase write response)
1      ``HP_DRAINED``   ``STATUS.HP_DRAINED`` rises
2      ``NP_DRAINED``   ``STATUS.NP_DRAINED`` rises
3      ``FATAL``        A completion record write returns an error
4      ``ECC_UNCORR``   ``ECC_UNCORR`` counts (store, outcome cache or follower recheck)
5      ``ECC_CORR``     ``ECC_CORR`` counts (store or outcome cache)
6      ``WATCHDOG``     ``WDOG_EXP`` counts (BP, SCL or UCI encoder watchdog)
7      ``INTERNAL``     ``INTERNAL_ERR`` counts
=====  ===============  ==============================================================

A bit of ``IRQ_STATUS`` is set by its event whatever ``IRQ_ENABLE`` holds. When a W1C
write and a new event hit the same bit in the same cycle, the event wins and the bit stays
set.

3.5 Rings
---------

Each ring is an array of ``SIZE`` entries starting at its base address. A descriptor
ring holds 64-byte descriptors and its base is 64-byte aligned. The completion ring
holds 32-byte records and its base is 32-byte aligned. The low address bits of a base
register read 0 and ignore writes.

A descriptor ring is empty when ``CI`` equals ``PI``. Firmware writes descriptors at
``PI`` and then advances ``PI`` (modulo ``SIZE``), so at most ``SIZE`` - 1 descriptors
are outstanding. The block reads descriptors in ring order from ``CI`` up to ``PI``
while the ring is enabled, not aborting and not halted, and it issues a read only when
the ring's reorder buffer has a free entry (16 on the high-priority ring, 4 on the
normal ring), so several reads of one ring can be in flight. ``CI`` advances past a
descriptor when its read completes and the block will not read it again, and firmware
can then reuse its slot at once. On the high-priority ring a fetched descriptor with
``OCC_START`` set, whatever its checks, holds ``CI`` at its slot until the block has taken
it for processing, which for an occasion start is after the scan has read the whole
occasion (section 5.3).

A read is issued when it is offered on AR. No descriptor or scan read of a ring is first
offered after the access phase of a ``CTRL`` write that clears the ring's enable bit or sets
its abort bit, or of an accepted set-up write of the ring. A read offered by then completes.
A read that the block had prepared but not yet offered is withdrawn and does not move
``CI``, so when the ring is enabled again without a set-up, that descriptor is read again
in ring order.

The block writes records at ``CQ_PI`` and advances it. The completion ring is full when
``CQ_PI`` + 1 equals ``CQ_CI`` modulo ``CQ_SIZE``; the writer then waits. Firmware
advances ``CQ_CI`` past the records that it has read.

A write of ``BASE_LO``, ``BASE_HI`` or ``SIZE`` with a strobe set is a ring set-up.
It sets that ring's ``PI`` and ``CI`` to 0, and for the completion ring it sets ``CQ_PI``
and ``CQ_CI`` to 0 and the phase to 1. A descriptor ring is active while it is enabled or
aborting, and the completion ring is active while either descriptor ring is active or
has an accepted job without a record (``STATUS.xx_BUSY``). A set-up write to an active
ring raises ``PSLVERR`` and is ignored. A descriptor ring that was disabled without an
abort can still have jobs in flight, and they complete with records as usual, their
sequence numbers continuing. Descriptor reads issued before a set-up complete, and their
descriptors are accepted and processed, but they do not move the new ring's ``CI``. Such a
read returns the slot as it is when the memory answers, so a descriptor that firmware
writes there before the reads complete can get two records. An abort and drain before the
set-up avoids this. Records written after a completion-ring set-up go to the new ring
from index 0. To start from a quiet ring, firmware aborts it and waits for
``STATUS.xx_DRAINED`` before the set-up.

3.6 BP settings and watchdogs
-----------------------------

``BP_SHIFT`` is the right shift of the channel LLRs on entry to BP, and ``BP_STABLE``,
``BP_OSC`` and ``BP_NOPROG`` are the thresholds S, O and P of the termination rules. Their
meaning is given in the architecture document, section 7, and a threshold of 0 turns its
rule off. ``BP_SHIFT`` is used from 0 to 2, and a value of 3 shifts by three bits under
the same rounding rule. The engines sample these registers when they accept a job. Each
watchdog counts the cycles of the job that its engine has accepted, and its reset value
covers the longest legal job of that engine (for BP, 63 iterations at N = 512 and the
load). The BP and UCI engines take their watchdog limit when they accept a job, and the SCL
watchdogs compare against ``WDOG_SCL`` as it stands. A limit of 0 makes every job expire at
once.

The reset values of the BP registers, with the descriptor settings ``TERM`` CRC, ``BP_ITER``
20 and ``BP_SCALE`` 14, were chosen on the bit-exact model for the BP target. With the dead
marks and the qualifying test of the architecture document (sections 6.6 and 7.6), list-8
SCL reaches BLER 1e-3 for DCI with K = 64 at -0.20 dB (E = 216) and -6.62 dB (E = 864), QPSK
over AWGN, and there BP resolves 92.3 % and 82.1 % of the transmitted DCIs with a mean of
4.91 and 6.91 iterations (``make bp-target``, 20,000 DCIs at each point). A candidate of noise
alone ends after 9.3 to 10.3 iterations on average (``make far``).

The reset values of ``BP_AMP``, ``BP_SEED`` and ``BP_GATE`` were chosen on the bit-exact
model from the first-attempt endings of sent DCIs and noise-only candidates at the SCL BLER
1e-2 point, so that a noise candidate stays well within its 0.25 allowance of extra
attempts (architecture document, section 11.4).

3.7 Error unit
--------------

The error unit counts the SECDED results of the channel LLR store and the outcome cache,
the final CRC recheck mismatches and the watchdog expiries. Each count saturates at
0xFFFFFFFF and is cleared by reset or by a write with any strobe set, whatever the data.
``ECC_FIRST`` captures the first error after reset or after it was cleared, and a later
error while it holds is only counted. Its fields are given in the following table.

=====  ============  =================================================================
Bits   Field         Description
=====  ============  =================================================================
31     ``VALID``     An error is captured; write 1 to clear the capture
30     ``UNCORR``    The captured error was uncorrectable
29:28  ``MEM``       0 channel LLR store, 1 outcome cache
24:16  ``SYNDROME``  SECDED syndrome (store: bits 23:16)
13:12  ``ENGINE``    Store: engine whose load read the row (1 BP, 2 SCL0, 3 SCL1). Cache: 0
9:0    ``WHERE``     Store: slot in bits 7:5, row in bits 4:0. Cache: entry in bits 5:0
=====  ============  =================================================================

Every row that a loader reads with an error counts one event, so one load of a slot can
count several, and rows read after an uncorrectable one in the same load may count too.
The error unit registers every event once, so a count, ``ECC_FIRST`` and the interrupt
cause follow the error by one cycle. A change of ``ECC_CORR``, ``ECC_UNCORR``,
``INTERNAL_ERR`` or ``WDOG_EXP``, or a capture of ``ECC_FIRST``, at the edge that ends the
access phase of the write that clears the register is kept after the clear, and one at an
earlier edge is cleared. A write with ``PSTRB`` of zero
clears nothing, and ``ECC_FIRST`` is cleared only by a write with ``PSTRB[3]`` set and
bit 31 at 1. When both memories report an error in one cycle, both are counted and the
store's is captured. Watchdog expiries or recheck mismatches of several sources in one cycle
count one each, so both SCL engines expiring together add two to ``WDOG_EXP``.
A follower whose final recheck fails counts an ``INTERNAL_ERR`` and a cache event of
``ECC_UNCORR``. ``ECC_INJECT`` flips chosen bits of the SECDED code word of the next write to
a chosen memory. Its fields are given in the following table. Injection is off at reset.

=====  ============  =================================================================
Bits   Field         Description
=====  ============  =================================================================
0      ``ARM``       Inject on the next write of ``MEM``. Cleared by the block after
                     the write unless ``PERSIST`` is set
1      ``DOUBLE``    Flip ``BIT1`` as well, so the error is uncorrectable
2      ``PERSIST``   Inject on every write of ``MEM`` while ``ARM`` is set
5:4    ``MEM``       0 channel LLR store, 1 outcome cache, 2 and 3 no memory
15:8   ``BIT0``      Code-word bit to flip (store 0 to 103, cache 0 to 255)
23:16  ``BIT1``      Second code-word bit, with ``DOUBLE``
=====  ============  =================================================================

The store's code word is data bits 0 to 95 followed by check bits 96 to 103, and the
cache's code word is data bits 0 to 246 followed by check bits 247 to 255. A bit
position outside the code word flips nothing, and with ``DOUBLE`` and ``BIT1`` equal to
``BIT0`` the two flips cancel. The store takes the injection settings in the cycle of
its write and the outcome cache a cycle or more before its write. When a write of
``ECC_INJECT`` meets a memory write that is being prepared or injected, which of the two
settings that memory write takes is free, and the written value holds for the writes
after it. A write of ``ECC_INJECT`` with ``PSTRB[0]`` in the cycle in which the block
clears ``ARM`` wins, and ``ARM`` keeps the written value.

3.8 SCL engines
---------------

The block has two SCL engines, SCL0 and SCL1, which take decode jobs from the same two SCL
queues (one per ring). The fields of ``SCL_EN`` are given in the following table.

=====  ============  ======  ====================================================
Bit    Field         Access  Description
=====  ============  ======  ====================================================
0      ``SCL0_EN``   RW      SCL0 takes new jobs
1      ``SCL1_EN``   RW      SCL1 takes new jobs
=====  ============  ======  ====================================================

The register is written only with ``PSTRB[0]`` set. A write that would clear both bits sets
``SCL0_EN`` and clears ``SCL1_EN``, so the register never holds two zeros, because queued BP
misses keep their store slots and with no SCL engine they would take every slot and stop
both rings. A disabled engine finishes the jobs already committed to it and takes no more,
so an engine can be disabled in mid-traffic without a drain. A job is committed to an
enabled engine whose next-job buffer is free: an idle engine first, then the engine whose
current job started earlier, and SCL0 when both are equal. Which engine decodes a job is a
matter of timing, so the choice is free, and no decision, record field other than
``ENGINE``, or order of records depends on it. ``WDOG_SCL`` is one limit, and each engine
counts its own job against it.

3.9 BP list mode
----------------

A decode job with ``BP_EN`` set and ``BP_LIST`` above 0 (section 4.1) runs BP in list mode.
When a BP attempt misses, the engine can start another attempt on the same slot, with a
pseudo-random perturbation added to the channel LLRs, and it runs up to ``BP_LIST`` such extra
attempts before the job goes to SCL. Attempt 0 is the single BP pass that a job with
``BP_LIST`` 0 runs, and extra attempts are numbered 1 to 3. A job with ``BP_EN`` 0 ignores
``BP_LIST``. PBCH jobs take the list mode like DCI candidates, and UCI jobs ignore it. The
fields of the three list-mode registers are given in the following table.

===========  =====  =========  ======  ======================================================
Register     Bits   Field      Reset   Description
===========  =====  =========  ======  ======================================================
``BP_AMP``   4:0    ``AMP``    2       Perturbation amplitude in 1/16 steps, 0 to 31
``BP_SEED``  15:0   ``SEED``   0xACE1  Seed S of the perturbation generator
``BP_GATE``  9:0    ``FLIPS``  4       An unconverged attempt whose smallest flip count is at
                                       most ``FLIPS`` lets the next attempt start
``BP_GATE``  16     ``CONV``   1       A converged attempt lets the next attempt start
``BP_GATE``  17     ``OSC``    1       An oscillating attempt lets the next attempt start
===========  =====  =========  ======  ======================================================

The engine samples these registers, like ``BP_SHIFT`` and the thresholds, when it accepts a
job, and every attempt of the job uses the values of that moment. Firmware writes them only
while no decode job is in flight. Which jobs a write at another time reaches is free, so a
retried job can run other attempts than its first pass.

**Attempts.** After attempt a ends with class converged, oscillation or unconverged, attempt
a + 1 starts when a is below ``BP_LIST`` and the gate allows it, that is when the class is
converged and ``CONV`` is 1, when the class is oscillation and ``OSC`` is 1, or when the class
is unconverged and the smallest flip count seen in attempt a (the count that the no-progress
rule tracks) is at most ``FLIPS``. Otherwise BP ends and the job goes to SCL. A resolved
attempt reports as a single pass does. An extra attempt reloads the slot from the channel LLR
store (N/16 rows, SECDED checked like any load), adds the perturbation, applies the
``BP_SHIFT`` input shift, clears the messages and runs with the job's ``BP_ITER``, ``BP_SCALE``
and ``TERM`` and the qualifying rule of the architecture document, section 7.6. Its first
iteration has no previous word, so it never counts as unchanged. The all-zero input rule of
the architecture document, section 7.2, applies to attempt 0 only, and an attempt 0 that it
ends is followed by no extra attempt. The BP watchdog restarts at the reload of each attempt.
Its expiry ends BP at once with class ``WATCHDOG``, and no further attempt starts. An abort
ends the job at any attempt as it ends a single pass.

**Perturbation.** Attempt a adds d(S, a, i) to the 6-bit channel LLR at codeword position i
and saturates the sum to -31 to +31, before the input shift. Positions i run from 0 to N - 1
in the slot's order, so lane l of store row r is position 16 r + l. d is computed from 16-bit
words as shown below, where every sum is modulo 2^16, rotl16(v, r) rotates v left by r bits,
and a[1:0] and i[8:0] are the low bits of a and i.

::

    v0  = {5'b0, a[1:0], i[8:0]} XOR S
    v1  = (v0 + rotl16(v0, 5)) XOR 0x9E37
    v2  = (v1 + rotl16(v1, 9)) XOR 0x79B9
    v3  = (v2 + rotl16(v2, 3)) XOR 0x7F4A
    u1  = v3[3:0] XOR v3[11:8]
    u2  = v3[7:4] XOR v3[15:12]
    t   = u1 + u2 - 15
    |d| = (|t| * AMP + 8) >> 4, and d has the sign of t

t lies in -15 to +15 with a triangular distribution, and the magnitude of d is at most 29. d
depends only on S, a and i, never on time or on other jobs. Punctured and shortened positions
keep their values (0 and +31) in every attempt. Which positions they are follows from N, E and
K alone. With B = N/32, position i lies in sub-block b = floor(i/B) at offset r = i mod B. Let
p be the index of b in the sub-block interleaver pattern P of TS 38.212 section 5.4.1.1 (so
P(p) = b), and j = pB + r. When E >= N no position is fixed. When E < N and 16K <= 7E
(puncturing), position i is fixed when j < N - E, and otherwise (shortening) when j >= E. K is
the descriptor's K, the 24 CRC bits included. The reset values were chosen on the bit-exact
model, and the architecture document (*Temagami-FEC architecture*, section 7) gives the
reasons for the distribution, the gate and these values.

3.10 Adaptive LLR quantization
------------------------------

The ``QUANT`` bit of a DCI or PBCH descriptor (section 4.1) selects how rate recovery turns
the job's LLR bytes into 6-bit channel LLRs. With ``QUANT`` 0 each byte is saturated to -31
to +31 and every sum is saturated to the same range. With ``QUANT`` 1 (the adaptive mode)
rate recovery keeps more range while it accumulates, estimates the mean LLR magnitude of the
job from the bytes themselves and applies a power-of-two gain 2^-s to the sums, with s from
-2 (gain 4) to +4 (gain 1/16), so that the mean magnitude per received position after the
gain lies near the target M. The bit-exact rule is given in the architecture document
(*Temagami-FEC architecture*, section 4), and its outline follows.

* Each byte is saturated to -127 to +127, so -128 reads as -127, and added to the 10-bit
  accumulator of its circular-buffer position, saturating to -511 to +511 at every add, in
  the order of mode 0 (the primary buffer in rate-matching order, then the linked buffer).
* S is the sum of the magnitudes of every saturated byte of the job, primary and linked,
  and P = min(E, N) is the number of received positions.
* s is the largest j from -2 to +4 for which 4S >= P M 2^(j + 2), and -2 when none holds.
* A sum v becomes sign(v) ((abs(v) + 2^(s-1)) >> s) for s > 0, v for s = 0 and v 2^-s for
  s < 0, saturated to -31 to +31. Punctured positions get 0 and shortened positions +31.
* The empty-slot rule of section 5.1 counts the final 6-bit values, so a sum that the gain
  rounds to 0 is not counted.

The fields of ``QUANT_M`` are given in the following table.

===========  =====  =====  ======  =========================================================
Register     Bits   Field  Reset   Description
===========  =====  =====  ======  =========================================================
``QUANT_M``  4:0    ``M``  4       Target mean magnitude per received position, 0 to 31
===========  =====  =====  ======  =========================================================

With M = 0 every comparison holds and s is +4. Rate recovery samples ``QUANT_M`` when it
starts a job's accumulation. Firmware writes it only while no decode job is in flight, and
which jobs a write at another time reaches is free. A job retried from memory therefore reads
the same bytes with the same M and chooses the same s. The shift that a job used is reported
in the record's ``Q_SHIFT`` field (section 6.1). UCI jobs ignore ``QUANT``. The reset value of
M was chosen on the bit-exact model (architecture document, section 4.6).

4. Descriptors
==============

4.1 Layout
----------

A descriptor is 64 bytes, 16 little-endian 32-bit words. Its fields are given in the
following table. Reserved bits must be 0 and are ignored.

=====  ========  ==============  ===============================================================
Word   Bits      Field           Description
=====  ========  ==============  ===============================================================
0      3:0       ``TYPE``        1 DCI candidate, 2 PBCH, 3 UCI encode
0      4         ``OCC_START``   First descriptor of a blind-search occasion
0      5         ``LINK``        Combine with the linked buffer at ``LINK_ADDR``
0      6         ``BP_EN``       Run the BP pass first
0      7         ``QUANT``       Adaptive LLR quantization (section 3.10), DCI and PBCH
0      9:8       ``TERM``        BP termination: 0 G-matrix, 1 CRC, 2 both, 3 reserved
0      11:10     ``LIST``        log2 of the list size (L = 1, 2, 4, 8)
0      15:12     ``LOG2N``       log2 of the mother code length N
0      31:16     ``TAG``         Copied into the record
1      10:0      ``K``           Decode: K including the 24 CRC bits. UCI: payload size A
1      29:16     ``E``           Rate-matched length in bits
2      5:0       ``BP_ITER``     BP iteration cap, 1 to 63
2      7:6       ``BP_LIST``     Extra BP attempts after a miss, 0 to 3 (section 3.9)
2      12:8      ``BP_SCALE``    BP scaling factor in 1/16 steps, 1 to 16
2      18:16     ``RNTI_CNT``    Number of RNTIs, 1 to 4 (DCI)
2      29:24     ``OCC_CNT``     Candidates in the occasion, 1 to 48 (with ``OCC_START``)
3      7:0       ``CCE``         First CCE of the candidate
3      12:8      ``AGG``         Aggregation level
4      15:0      ``RNTI0``
4      31:16     ``RNTI1``
5      15:0      ``RNTI2``
5      31:16     ``RNTI3``
6, 7   39:0      ``IN_ADDR``     LLR buffer (decode) or payload buffer (UCI); word 7 holds bits 39:32
8, 9   39:0      ``LINK_ADDR``   Linked candidate's LLR buffer
10,11  39:0      ``OUT_ADDR``    UCI output buffer, 16-byte aligned
=====  ========  ==============  ===============================================================

4.2 Buffers
-----------

A decode job reads ``E`` bytes at ``IN_ADDR``: byte j is the signed 8-bit LLR of the
rate-matched bit e_j, positive for bit 0. A linked job also reads ``E`` bytes at
``LINK_ADDR``. A UCI job reads ceil(A/8) bytes at ``IN_ADDR``, payload bit a_i being
bit i mod 8 of byte i/8, and writes ceil(E/8) bytes at ``OUT_ADDR``, coded bit f_j
(after the channel interleaver, code blocks concatenated) being bit j mod 8 of byte
j/8. Unused bits of the last output byte are written as 0, and the remaining bytes of
its 16-byte beat are not written (their strobes are low). Buffers other than the UCI
output have any byte alignment. With C = 2 and an odd E, each code block carries
floor(E/2) bits and coded bit E - 1 is written as 0.

4.3 Field checks
----------------

Every fetched descriptor is checked before it is accepted for processing. The checks
run in the order of the following table, and the first that fails sets the record's
status. A rejected descriptor still gets a record in ring order, and it never starts a
job.

====  ========================  ========================================================
No.   Status                    Failing condition
====  ========================  ========================================================
1     ``ERR_TYPE`` 0x10         ``TYPE`` not 1, 2 or 3; DCI on the normal ring; PBCH or
                                UCI on the high-priority ring
2     ``ERR_N`` 0x11            decode ``LOG2N`` outside 5 to 9; UCI outside 5 to 10
3     ``ERR_K`` 0x12            DCI K outside 36 to 164; PBCH K not 56; UCI A outside
                                12 to 1706
4     ``ERR_E`` 0x13            E = 0; decode E > 8192
5     ``ERR_K_N`` 0x14          decode K > N
6     ``ERR_K_E`` 0x15          decode K > E
7     ``ERR_UCI_CB`` 0x16       UCI code-block rule of section 4.4 fails
8     ``ERR_OCC`` 0x17          DCI with ``OCC_START`` and ``OCC_CNT`` outside 1 to 48
9     ``ERR_RNTI`` 0x18         DCI with ``RNTI_CNT`` outside 1 to 4
10    ``ERR_TERM`` 0x19         decode job with ``TERM`` = 3
11    ``ERR_BP`` 0x1A           decode job with ``BP_EN`` set and ``BP_ITER`` = 0,
                                ``BP_SCALE`` outside 1 to 16, or ``BP_LIST`` above 0
                                with ``LIST`` below 2 (L = 1 or 2)
12    ``ERR_LINK`` 0x1B         ``LINK`` on a PBCH or UCI job
13    ``ERR_ALIGN`` 0x1C        UCI ``OUT_ADDR`` not 16-byte aligned
14    ``ERR_OCC_VISIBLE`` 0x1D  DCI with ``OCC_START`` and ``OCC_CNT`` larger than the
                                number of descriptors visible in the cycle in which the
                                block requests its read (``PI`` minus its own index,
                                modulo ``SIZE``, so it counts itself)
====  ========================  ========================================================

Fields that a job type does not use are not checked (for example ``RNTI_CNT`` of a
PBCH job, or ``OCC_START`` on the normal ring, which is ignored). N is taken from the
descriptor as given; firmware chooses it by the standard's rule, and the block does
not recompute it. After an ``ERR_OCC_VISIBLE`` start descriptor, the visible
descriptors of that occasion are processed ungrouped. The request of check 14 can come some
cycles before the read is offered on AR, and only firmware that breaks the rule of section
5.3 can see the difference.

4.4 UCI code-block rule
-----------------------

For a UCI job the block derives the code-block parameters of TS 38.212 sections 5.2.1
and 6.3.1.2.1 from A and E: C = 2 when A >= 1013, or when A >= 360 and E >= 1088, else
C = 1. The CRC length L is 6 for A from 12 to 19 and 11 otherwise, and n_PC is 3 for A
from 12 to 19 and 0 otherwise. K_r = ceil(A/C) + L and E_r = floor(E/C). The job is
rejected with ``ERR_UCI_CB`` unless K_r + n_PC <= N, K_r + n_PC <= E_r and
E_r <= 8192.

The encoder forms up to 32 coded bits a cycle. When the bus does not stall, a UCI job with
A = 1,706, N = 1,024 and two code blocks, alone in the block, completes within 600 cycles
for E = 8,192 and within 900 cycles for E = 16,383, the largest E that the code-block rule
admits. The cycles are counted from the last beat of its descriptor read to the cycle in
which the first write address of its record is accepted.

5. Operation
============

5.1 Decode jobs
---------------

A DCI candidate is decoded with the list size, BP settings and termination mode of its
descriptor, and each of its RNTIs is tried. PBCH jobs use CRC24C without leading ones
and without RNTI scrambling, and their payload A = 32. A decode job whose slot has fewer
than K nonzero recovered LLRs at positions that are neither punctured nor shortened
completes as not found without running an engine (an empty slot). Such a slot cannot
determine K bits, and a decode of it could report a codeword that agrees with it by
construction, for example the all-zero PBCH codeword of a blanked occasion. An all-zero
slot is empty.

BP never counts a CRC pass of a PBCH word whose K decided information bits (payload and
CRC) are all 0, and treats that word as one whose CRC failed, in every attempt and with
every ``TERM``. The all-zero word passes CRC24C without leading ones on any input, and weak
slots with K or more small nonzero LLRs decide it, so BP would otherwise report the all-zero
MIB for them. SCL does not apply the rule, and a MIB whose encoded word is all zero is
decoded by SCL.

5.2 Records
-----------

Every accepted descriptor yields exactly one record. The records of one descriptor ring
appear in the completion ring in that ring's order. Records of the two rings interleave
in the order in which they complete, and this order between rings is free. Each record
carries its ring and the ring's 16-bit sequence number, which counts fetched descriptors
from 0 after reset, wraps at 65,536 and is not restarted by a ring set-up, so a testbench
matches records by ring and sequence number.

A record is written in two steps, so that a poller never sees a half-written record:
first all 32 bytes with the phase bit inverted (the value the slot held on the previous
pass), then, after that write's response, the first 32-bit word again with the correct
phase bit (a one-beat burst with ``WSTRB`` = 0x000F). ``IRQ_STATUS.RECORD`` rises after
the second write's response, at most 4 cycles after the cycle in which that response is
accepted on the B channel. ``CQ_PI`` advances after the second response. The phase is
1 on the first pass over the ring and inverts at each wrap, so firmware that initializes
the ring to zero sees a new record when the phase bit differs from its previous pass.

A UCI record is written only after the write responses of the job's output buffer.

5.3 Blind-search occasions
--------------------------

The first descriptor of an occasion has ``OCC_START`` and the number of candidates in
``OCC_CNT``, itself included. Firmware makes every descriptor of the occasion visible
(advances ``PI``) before it advances ``PI`` past the start descriptor, and does not change a
descriptor once visible. When the start descriptor is fetched and passes its checks, the
block reads all ``OCC_CNT`` descriptors of the occasion once (the scan) and forms the decode
groups before the first candidate is processed. Candidates whose ``IN_ADDR``, ``CCE``,
``AGG``, ``LOG2N``, ``K``, ``E``, ``LIST``, ``BP_EN``, ``BP_ITER``, ``BP_SCALE``, ``TERM``,
``BP_LIST`` and ``QUANT`` are equal form one group, whose RNTIs are the union of the members' RNTIs. A candidate whose
RNTIs would bring the union past four distinct values starts a new group with the same key,
and later candidates of that key join the newest group. The first member in ring order
leads. Linked candidates, descriptors that fail a field check or whose scan read fails, and
descriptors outside an occasion are never grouped. When the start descriptor fails a check
or its read fails, the rest of the occasion is processed ungrouped in ring order.

The leader is decoded with the union of RNTIs, and its matched RNTI is the lowest passing
index of the union in ring order of first appearance. A follower is not decoded: its record
copies the group's outcome (``STATUS`` ``OK`` or ``NOT_FOUND``, ``ENGINE``, ``BP_ITERS``,
``BP_CLASS``, ``BP_EXTRA``, ``RETRIED``, ``METRIC``, ``Q_SHIFT`` and ``PAYLOAD``) with ``FOLLOWER`` set and ``LEADER``
holding the leader's ring index. Every member's record, the leader's included, reports
``FOUND`` only when the matched RNTI is in its own list, with ``RNTI_IDX`` its index in its
own list (the lowest index where it appears); otherwise it reports ``NOT_FOUND`` with
``RNTI``, ``RNTI_IDX`` and ``PAYLOAD`` 0. A filtered record keeps ``ENGINE``, ``BP_ITERS``,
``BP_CLASS``, ``BP_EXTRA``, ``RETRIED``, ``METRIC`` and ``Q_SHIFT`` of the outcome.

A follower is decoded as a job of its own, with its own RNTIs and ``FOLLOWER`` 0, when its
leader has no decode outcome (the leader's record has any status other than ``OK`` and
``NOT_FOUND``), when the group's stored outcome is uncorrectable, or when the outcome fails
the CRC recheck with the follower's matched RNTI. A follower whose leader has no decode
outcome does not read the outcome cache, so it never counts a cache event. Only a leader with
a decode outcome writes the cache, and an ``ECC_INJECT`` armed for the cache is taken by the
next such write. When a ring is aborted, a follower whose leader has a decode outcome
completes from it; every other follower without a result completes ``ABORTED``. Abort and
ring set-up end any scan in progress, and the candidates fetched after it are ungrouped. A
set-up also ends the occasion being admitted, so its members that the block has not yet
taken are ungrouped, even when its scan had ended. No scan read is first offered after the access
phase of that write. An ``OCC_START``
descriptor fetched before a ring set-up starts no scan when the block takes it, because
firmware may have reused its occasion's slots, so its occasion is ungrouped too. Clearing
the enable bit alone pauses a scan without ending it, because its occasion start is already
accepted and holds ``CI`` at its slot. No scan read is first offered after the access phase
of that write, and the scan reads the rest of the occasion once the ring is enabled again.

A descriptor inside an occasion can carry its own ``OCC_START``. It is a member of that
occasion and starts no occasion of its own, but checks 8 and 14 still apply to it, and
check 14 counts the descriptors visible at its own fetch. The scan cannot evaluate check 14,
because ``PI`` can advance between the scan and that fetch, so it groups such a member as if
the check passed. A member rejected with ``ERR_OCC_VISIBLE`` at its fetch keeps the place
that the scan gave it. Its RNTIs stay in its group's union, and when it leads, its group has
no decode outcome, so each of its followers is decoded as a job of its own. The groups are
not formed again without it, because the member can be fetched after a leader of its key
has been decoded. With 16 reorder buffer entries on the high-priority ring, for example,
position 16 of an occasion is fetched only after the leader at position 0 has completed,
and a member there would decide which RNTIs that leader's union should have held.

5.4 Read and write errors
-------------------------

A read error on a descriptor gives a record with ``ERR_DESC_SLVERR`` or
``ERR_DESC_DECERR``, ``TAG`` 0 and ``FOUND`` 0, and the ring continues with the next
descriptor. A read error on an LLR or payload buffer completes that job with
``ERR_RD_SLVERR`` or ``ERR_RD_DECERR``. A write error on a UCI output completes that
job with ``ERR_WR_SLVERR`` or ``ERR_WR_DECERR``. When several errors hit one job, the
first one seen is reported.

A write error on either write of a completion record halts both rings, sets
``STATUS.FATAL`` and ``STATUS.HALTED`` and raises ``IRQ_STATUS.FATAL``. ``CQ_PI`` does not
advance for that record. Until reset no descriptor is fetched and no record is written.
No descriptor or scan read of either ring is first offered after the first cycle in which
a ``STATUS`` read returns ``HALTED``. Jobs already accepted still run, so their LLR and
payload reads and UCI output writes can still appear on the bus, and their results wait in
the reorder buffers with ``STATUS.xx_BUSY`` set. An occasion start whose scan had not ended
is never processed, and neither are the high-priority jobs behind it. An abort requested after the error never drains, so reset is the
only way out.

5.5 Store errors and watchdogs
------------------------------

An uncorrectable error in the channel LLR store, found when an engine loads a job,
sends that job back to rate recovery, which reads its LLRs again. A second
uncorrectable error on the same job completes it with ``ERR_ECC``. A correctable error
is corrected and counted. A retried job's record has ``RETRIED`` set. The SCL watchdog
retries a job once in the same way, and completes it with ``ERR_WATCHDOG`` on the
second expiry. A retried SCL job can run on either SCL engine. A job is retried at most once: an uncorrectable load by either engine or
an SCL expiry after the retry ends it with ``ERR_ECC`` or ``ERR_WATCHDOG``. An expired BP
watchdog sends the job to SCL with class ``WATCHDOG``, and a UCI watchdog expiry completes the
job with ``ERR_WATCHDOG``. Each expiry is counted in ``WDOG_EXP`` and sets
``IRQ_STATUS.WATCHDOG``.

In the BP list mode (section 3.9) an uncorrectable row on the reload of extra attempt a sends
the job back to rate recovery like any store error, and the retry resumes BP at attempt a,
because the earlier attempts would only repeat their misses. A second uncorrectable error
completes the job with ``ERR_ECC`` as above. A retry after BP has finished, for an SCL store
error or an SCL watchdog expiry, goes to SCL and keeps ``BP_ITERS``, ``BP_CLASS`` and
``BP_EXTRA``.

5.6 Abort and drain
-------------------

Writing ``CTRL.HP_ABORT`` or ``CTRL.NP_ABORT`` stops the ring's descriptor fetches, so
descriptors not yet fetched are not accepted and get no record. A descriptor read
already issued completes and its descriptor is accepted. It completes ``ABORTED`` when it
passes its field checks, and with its own status when a check or the read fails. Every
accepted job of the ring that has no result yet completes with ``ABORTED``. A job whose
result reached the block's reorder buffer no later than the access phase of the abort
write keeps its result, and a record that is being written is finished. Section 5.3 gives
the rule for the followers of an occasion.

AXI bursts already issued complete, read data is discarded and write bursts are finished. A
decode job that rate recovery has started, or that has been offered to it, still reads its
whole LLR buffer (and linked buffer) before it completes, so read bursts for it can be
issued after the abort request. A job whose LLR read failed has no result until its whole
buffer has been read, so an abort before then completes it ``ABORTED``. The UCI encoder
finishes the payload read and output writes that it has already requested, a request
waiting for the bus included, and requests nothing more. On a bus that takes every address
and beat at once, with no other transfer waiting and the limit of 8 write bursts without
their response (section 2.4) not reached, no payload read address of the aborted job is
offered more than 5 cycles after the edge that ends the access phase of the abort write, or
7 cycles for the second burst of a payload read split at a 4 KB line, and no output write
address more than 9 cycles after that edge. Each wait of the read or write arbiter for
another transfer adds to these bounds. When the ring has no accepted job without a record
and none of its descriptor, scan, LLR, payload or output transfers is in flight,
``STATUS.xx_DRAINED`` and ``IRQ_STATUS.xx_DRAINED`` are set and ``xx_ABORTING`` clears. For
a ring with nothing in flight, ``STATUS.xx_DRAINED`` is set at the end of the cycle after
the access phase of the abort write.

5.7 Requests that meet
----------------------

The outcome of requests that meet on one register or resource is given in the following
table.

==================================================  ==============================================
Requests                                            Outcome
==================================================  ==============================================
APB read of a register that the block updates       The read returns the value of its setup phase
W1C of an ``IRQ_STATUS`` bit and a new event        The bit stays set
Counter clear and a new event                       A count change at the edge that ends the
                                                    access phase of the clearing write is kept,
                                                    and one at an earlier edge is cleared
``ECC_FIRST`` clear and a new error                 A capture at the edge that ends the access
                                                    phase of the clearing write is kept, and one
                                                    at an earlier edge is cleared
``ECC_INJECT`` write and a pending injection        Section 3.7: free, except that a write with
                                                    ``PSTRB[0]`` wins over the block's clear of
                                                    ``ARM``
``PI`` written while a fetch of that ring is        The fetch completes, and the new ``PI`` is
in flight                                           used from the next cycle
``CQ_CI`` written while the writer waits on a       The writer sees the new value in the next
full ring                                           cycle and continues
Ring set-up while descriptor reads of that          The reads complete and their descriptors get
ring are in flight                                  records, but they do not move the new ``CI``
Ring set-up while the ring is active                Ignored, ``PSLVERR``
Abort and enable in one ``CTRL`` write              The ring is disabled and aborting
Enable bit written while the ring is aborting       Ignored
Abort request and a job result in one cycle         The result is kept (the job had finished)
Abort request and a record being written            The record is finished with its result
Abort request and a descriptor read in flight       The descriptor is accepted and completes
                                                    ``ABORTED``, or with its check or read status
Abort request and an LLR read in flight             The job's whole buffer is read and discarded,
                                                    then the job completes ``ABORTED``
Abort request after a completion-write error        The ring never drains
Completion ring full                                The writer waits, results wait in the reorder
                                                    buffers and fetches stop when a reorder
                                                    buffer is full, so nothing is lost
Occasion start with candidates not yet visible      ``ERR_OCC_VISIBLE`` on the start descriptor,
                                                    the rest processed ungrouped
Records of the two rings ready together             Either order (free), and each ring stays in
                                                    order
SCL job with both SCL engines free to take it       Section 3.8: idle engine first, then the
                                                    earlier start, then SCL0; ``ENGINE`` 2 or 3
                                                    (free)
``SCL_EN`` write that disables an engine with a     The committed jobs finish on that engine
job committed to it
``SCL_EN`` write of 0 to both bits                  ``SCL_EN`` reads 0x1
``BP_AMP``, ``BP_SEED``, ``BP_GATE`` or another     Every attempt of the job uses the values
BP register written while BP runs a job             sampled when BP accepted it, and the new
                                                    values apply from the next job that BP
                                                    accepts, a retried job included
Abort request during an extra BP attempt            As for a single pass, the job completes
                                                    ``ABORTED``
Reset while AXI transfers are in flight             Section 2.2: the interconnect and memory are
                                                    reset too, and no old response returns
==================================================  ==============================================

6. Completion records
=====================

6.1 Layout
----------

A record is 32 bytes, 8 little-endian 32-bit words. Its fields are given in the following
table.

=====  ========  ===============  ==============================================================
Word   Bits      Field            Description
=====  ========  ===============  ==============================================================
0      0         ``PHASE``        Phase of the ring pass (section 5.2)
0      1         ``RING``         0 high-priority, 1 normal
0      2         ``FOUND``        A DCI or PBCH payload is reported
0      3         ``FOLLOWER``     The record copies its group leader's outcome
0      15:8      ``STATUS``       Status code (section 6.2)
0      31:16     ``TAG``          Descriptor tag
1      15:0      ``SEQ``          Ring sequence number
1      31:16     ``RNTI``         Matched RNTI (DCI, when ``FOUND``)
2      1:0       ``RNTI_IDX``     Index of the matched RNTI in the descriptor's list
2      3:2       ``ENGINE``       Engine whose result completed the job: 0 none, 1 BP, 2 SCL0,
                                   3 SCL1
2      9:4       ``BP_ITERS``     BP iterations run
2      12:10     ``BP_CLASS``     0 not run, 1 resolved, 2 converged, 3 oscillation,
                                  4 unconverged, 5 watchdog
2      13        ``RETRIED``      The job was retried after a store error or watchdog
2      23:14     ``METRIC``       Path metric of the reported SCL path, saturated
2      25:24     ``BP_EXTRA``     Extra BP attempts run, 0 to 3 (section 3.9)
2      29:26     ``Q_SHIFT``      Shift s of the adaptive mode, two's complement -2 to +4
                                  (section 3.10)
3      9:0       ``LEADER``       Ring index of the group leader (followers)
3..7   31:16...  ``PAYLOAD``      Payload a_0 to a_(A-1): record bits 112 to 255,
                                  a_i at record bit 112 + i (byte 14 + i/8, bit i mod 8)
=====  ========  ===============  ==============================================================

Fields that do not apply are 0. A record without ``FOUND`` has ``RNTI``, ``RNTI_IDX`` and
``PAYLOAD`` 0, payload bits at and above A are 0, and ``METRIC`` is 0 unless SCL reported
the payload. ``METRIC`` is the reported path's metric with every normalization offset of
its decode added back, saturated at 1023. It is in units of the job's 6-bit channel LLRs, so
in the adaptive mode it includes the gain 2^-s. ``Q_SHIFT`` is the shift s that rate recovery
chose for a job with ``QUANT`` 1, and it is given in every record with ``STATUS`` ``OK`` or
``NOT_FOUND`` of such a job, an empty slot's included. It is 0 for a job with ``QUANT`` 0,
for a UCI job and in every record with another status. ``ENGINE`` is 0 when a decode job ended outside
an engine (a read error or an empty slot), and in every record of a UCI job, a rejected
descriptor or a failed descriptor read. An ``ERR_WATCHDOG`` or ``ERR_ECC`` record of a decode
job gives in ``ENGINE`` the engine whose expiry or load ended it, has ``RETRIED`` set, and
keeps the BP fields of a finished BP pass. ``BP_ITERS`` and ``BP_CLASS`` describe the last
attempt of the job's finished BP pass, and ``BP_EXTRA`` is the number of that attempt, which
is the number of extra attempts that ran (an attempt runs once its reload starts, and an
attempt resumed after a store error counts once). A later SCL decode keeps all three. A BP
pass that ended in a second store error reports ``BP_ITERS`` 0, ``BP_CLASS`` not run and
``BP_EXTRA`` 0, and a job without BP has ``BP_CLASS`` not run and ``BP_EXTRA`` 0.

An ``ABORTED`` record carries ``PHASE``, ``RING``, ``TAG``, ``SEQ`` and ``STATUS`` only, and
every other field is 0, whatever the job had done before the abort.

6.2 Status codes
----------------

The status codes are given in the following table.

======  ======================  ======================================================
Code    Name                    Meaning
======  ======================  ======================================================
0x00    ``OK``                  Decode found (``FOUND`` = 1) or encode done
0x01    ``NOT_FOUND``           Decode ran and found nothing
0x10    ``ERR_TYPE`` ...        Field checks, section 4.3 (0x10 to 0x1D)
0x20    ``ERR_DESC_SLVERR``     Descriptor read returned SLVERR
0x21    ``ERR_DESC_DECERR``     Descriptor read returned DECERR
0x22    ``ERR_RD_SLVERR``       LLR or payload read returned SLVERR
0x23    ``ERR_RD_DECERR``       LLR or payload read returned DECERR
0x24    ``ERR_WR_SLVERR``       UCI output write returned SLVERR
0x25    ``ERR_WR_DECERR``       UCI output write returned DECERR
0x30    ``ERR_ECC``             Second uncorrectable store error on the job
0x31    ``ERR_WATCHDOG``        Watchdog expired twice (SCL) or once (UCI)
0x3F    ``UNSUPPORTED``         Job type valid but not present in this build
0x40    ``ABORTED``             Job aborted by abort-and-drain
======  ======================  ======================================================

7. Ordering and bounds
======================

Each descriptor ring's records are written in ring order. A job's record is written
after every write of that job has been acknowledged, and ``IRQ_STATUS.RECORD`` rises
after the record's phase write is acknowledged. The high-priority ring is preferred when
a job is committed to an engine, but a normal job waiting at the head of its queue is
committed after at most 8 high-priority commits have passed it. The rule applies to the BP
engine and to the SCL engines, and the SCL commits of both engines count together. Every accepted descriptor
completes within a bound set by the watchdog limits and the job sizes while the completion
ring is being drained by firmware.

Code construction builds the tables of SCL jobs first, then those of BP jobs, and those of
UCI jobs last. A UCI job whose build has waited through four SCL builds goes before the next
SCL build, and one that has waited through two BP builds goes before the next BP build, so
a UCI job's build waits for at most seven builds whatever the decode load. The SCL aging takes
effect when SCL requests queue up, for example short SCL jobs whose LLRs were fetched while
longer jobs decoded. Under a steady load of the shortest SCL jobs it is not reached: a table
build takes about 30 cycles, rate recovery starts a job every 35 to 49 cycles, and an engine
raises its next request only when its job ends, so code construction is free between SCL
builds and takes a waiting UCI request after at most one of them.

8. Software view
================

The header ``sw/tmg_regs.h`` gives the register addresses, fields, descriptor and record
layouts and status codes of this document as C macros.

9. Build contents
=================

The current build and its known gaps are listed in the README. Registers of a unit that
the build does not contain keep the values written to them, and nothing reads them.
