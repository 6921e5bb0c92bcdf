.. ---------------------------------------------------------------------------
.. architecture.rst : units, algorithms, memories and budgets
.. ---------------------------------------------------------------------------

================================
Temagami-FEC architecture
================================

1. Design
=========

Temagami-FEC decodes NR polar codes for PDCCH blind search and PBCH and encodes
UCI. The command processor fetches descriptors from two rings, the scheduler gives
each decode job a slot of the channel LLR store, rate recovery fills the slot from
the LLR buffer in memory, code construction builds the job's tables in an engine's
next-job buffer, and the engine decodes. Results return to per-ring reorder buffers,
and the command processor writes the records in ring order. A BP pass runs first on
every candidate and hands its misses to the SCL decoder, so the two engines work on
different candidates at once.

The block diagram below shows the units and the main data flow.

.. code-block:: text

              APB4 ---> tmg_regs <------------------------------------+
                            |                                         |
   AXI4 <--> tmg_dma <--> tmg_cmd (rings, checks, reorder, records)   |
               ^   ^          |                                       |
               |   |          v                                       |
               |   |     tmg_bsched (slots, groups, BP->SCL, watchdogs)
               |   |      |         |            |          |         |
               |   +-- tmg_ratercv  |            |          |      tmg_err
               |          |         v            v          v         |
               |          +--> tmg_llr_store --> tmg_bp   tmg_scl ----+
               |               (SECDED slots)       ^     (tmg_sorter,
               |                                    |      tmg_crc_*)
               |                 tmg_codecon -------+--------+
               +------------ tmg_uci_enc <----------+

One clock (``clk``, 491.52 MHz, 2.034 ns) serves APB, AXI and the core. One
synchronous active-low reset (``rst_n``) resets all control state.

2. Units
========

Each unit is a directory under ``rtl/``. The units are listed in the following table.

================  ==========================  ==================================================
Directory         Modules                     Function
================  ==========================  ==================================================
``regs``          ``tmg_regs``                APB4 slave, ring registers, interrupt
``cmd``           ``tmg_cmd`` and parts       Descriptor fetch, field checks, reorder buffers,
                                              completion writer, abort-and-drain
``dma``           ``tmg_dma`` and parts       AXI4 master, arbiters, realignment
``bsched``        ``tmg_bsched`` and parts    Slots, dispatch, engine queues, priority,
                                              SCL watchdog
``ratercv``       ``tmg_ratercv``             Rate recovery into a store slot
``llr_store``     ``tmg_llr_store``           Channel LLR store, SECDED, port arbitration
``codecon``       ``tmg_codecon``             Frozen set and code tables
``bp``            ``tmg_bp`` and parts        BP engine: core, tables, checker, termination
``scl``           ``tmg_scl`` and parts       SCL list decoder
``sorter``        ``tmg_sorter``              16-to-8 selection network
``crc``           ``tmg_crc_*``               CRC calculation, trackers, final check
``uci``           ``tmg_uci_*``               UCI encoder
``err``           ``tmg_err``                 Error counts, first-error capture, injection
``common``        ``tmg_ram_*``,              RAM wrappers, FIFO, SECDED
                  ``tmg_fifo``,
                  ``tmg_secded_*``
``top``           ``tmg_top``                 Top level
================  ==========================  ==================================================

The command processor also holds the occasion scan, the group table and the outcome
cache, and the scheduler holds the SCL watchdog.

3. Number formats
=================

The number formats are given in the following table. Saturation is symmetric: a value
beyond the range is replaced by the nearest end of the range.

=======================  ======  =============  =============================================
Quantity                 Bits    Range          Notes
=======================  ======  =============  =============================================
LLR byte in memory       8       -128 to 127    Positive means bit 0
Channel LLR              6       -31 to 31      Memory LLR saturated; shortened bits +31
SCL internal LLR         8       -127 to 127    Every f and g result saturated
BP message               7       -63 to 63      Frozen prior +63
Path metric              10      0 to 1023      Unsigned, saturating
=======================  ======  =============  =============================================

The hard decision of an LLR x is 1 when x < 0 and 0 otherwise, so x = 0 decides 0.

4. Rate recovery
================

4.1 Bit selection
-----------------

Rate recovery inverts the bit selection of TS 38.212 section 5.4.1.2. With N the mother
code length, E the rate-matched length and K the decode K, the mode is repetition when
E >= N, puncturing when E < N and 16K <= 7E, and shortening otherwise. Rate-matched bit
e_j comes from circular-buffer position k(j): k = j mod N for repetition, k = j + N - E
for puncturing, and k = j for shortening.

4.2 Accumulation
----------------

In mode 0 (descriptor ``QUANT`` 0) each input byte is first saturated to the channel
range, -31 to 31. The accumulator holds one 10-bit value per circular-buffer position,
starts at 0, and receives the primary buffer's LLRs for j = 0 to E - 1 in that order,
then the linked buffer's in the same order. Every add saturates to -31 to 31, so the
result depends on the arrival order. The adaptive mode uses the same accumulator and the
same order with wider saturations (section 4.5).
The accumulator has 16 banks, and position k lies in bank k mod 16. A 16-byte beat is
rotated so that LLR j goes to bank k(j) mod 16, so one beat writes each bank at most once.

4.3 Drain
---------

After the last LLR, the accumulator is drained through the sub-block de-interleaver of
TS 38.212 section 5.4.1.1 into the job's store slot in codeword order: codeword position
d receives accumulator position k where d = J(k), J(k) = P(floor(32k/N)) N/32 + (k mod
N/32). A position never written gets 0 when punctured (k < N - E) and +31 when shortened
(k >= E). For N up to 256 two positions of one 16-LLR store row can fall in one bank, so
the drain takes up to two cycles per row. In mode 0 the drain writes each accumulator value
as it is, and in the adaptive mode after the gain of section 4.5.

4.4 Empty slots
---------------

Rate recovery counts the nonzero LLRs of the slot at the received positions, which are
every position for repetition, k >= N - E for puncturing and k < E for shortening. The
count is taken on the final 6-bit values that the drain writes, after the saturating sums,
the linked buffer and, in the adaptive mode, the gain, so a repeated LLR that sums to 0 and
a sum that the gain rounds to 0 do not count. A slot with fewer than K nonzero
received LLRs is empty. An empty slot completes as not found without a BP or SCL decode,
and an all-zero slot is one case of it. Fewer than K nonzero values cannot determine K
bits, and a decoder would return a word that agrees with them by construction, which for
PBCH can be a valid codeword such as all zeros.

4.5 Adaptive mode
-----------------

With ``QUANT`` 1 each input byte is saturated to -127 to 127 (so -128 reads as -127) and
added to the accumulator with saturation to -511 to 511 at every add, in the order of
section 4.2, so the result depends on that order exactly as in mode 0. Summed without
saturation, four bytes of +127 from the primary buffer and then +127 and three bytes of
-127 from the linked buffer at one position would give 254; with the saturation at every
add they give 511 - 381 = 130.

From the same beats rate recovery sums the magnitudes of the saturated bytes, S over every
received byte of the job (primary and linked), into 21 bits, which holds 2 x 8,192 x 127.
The decoders see one sum per position, so the mean is taken per received position,
P = min(E, N). After the last byte and before the first drain row, the shift is chosen as
follows.

::

   s = the largest j in {-2, ..., +4} with 4S >= P M 2^(j + 2), or -2 when none holds

with M the ``QUANT_M`` value sampled at the job's start. The comparisons are exact in
integers and use one product P M. Whenever s lies inside its range, the mean magnitude per
received position after the gain, S / (P 2^s), lies in [M, 2M).

At the drain every accumulator value v becomes the channel LLR c given below.

::

   c = sat31(sign(v) ((|v| + r) >> s))   for s >= 0, r = 2^(s - 1) for s > 0, r = 0 for s = 0
   c = sat31(v 2^-s)                     for s < 0

where sat31 saturates to -31 to 31. The rounding is the symmetric rule of BP's input shift
(section 7.2), so a value and its negation give opposite LLRs. Punctured positions get 0
and shortened positions +31 under every shift. The record reports s in ``Q_SHIFT``, and SCL's
``METRIC`` is in units of these channel LLRs.

4.6 Choice of M
---------------

The reset value of ``QUANT_M`` and the range of s were chosen on the bit-exact model with DCI
K = 64, four RNTIs, L = 8 and QPSK over AWGN, the demapper writing each byte as round(c L)
saturated to -127 to +127, with L the exact LLR in nats and c the demapper scale in bytes a
nat. Every M was run on the same codewords, 2,000 a point on a 0.25 dB grid near BLER 1e-2
(``tmg_model.quant --study``, the study option of the program that ``make quant`` runs). The
following table gives the gap of the adaptive mode to the floating-point list-8 decoder at
BLER 1e-2 in dB and, in parentheses, the share of jobs whose s lies at an end of its range
(-2 or +4) at the grid point nearest the floating-point crossing (-0.75 dB at E = 216 and
-7.50 dB at E = 864).

=====  ==  =============  =============  =============  =============  =============  =============
E      c   M = 4          M = 6          M = 8          M = 10         M = 12         M = 16
=====  ==  =============  =============  =============  =============  =============  =============
216    2   +0.08 (0 %)    +0.08 (0 %)    +0.13 (36 %)   +0.13 (100 %)  +0.13 (100 %)  +0.13 (100 %)
216    4   +0.12 (0 %)    +0.09 (0 %)    +0.12 (0 %)    +0.13 (0 %)    +0.13 (0 %)    +0.22 (36 %)
216    8   +0.08 (0 %)    +0.07 (0 %)    +0.13 (0 %)    +0.13 (0 %)    +0.13 (0 %)    +0.24 (0 %)
216    16  +0.12 (0 %)    +0.07 (0 %)    +0.10 (0 %)    +0.12 (0 %)    +0.12 (0 %)    +0.24 (0 %)
864    2   +0.15 (0 %)    +0.12 (100 %)  +0.12 (100 %)  +0.12 (100 %)  +0.12 (100 %)  +0.12 (100 %)
864    4   +0.11 (0 %)    +0.11 (0 %)    +0.11 (0 %)    +0.19 (72 %)   +0.24 (100 %)  +0.24 (100 %)
864    8   +0.08 (0 %)    +0.02 (0 %)    +0.02 (0 %)    +0.07 (0 %)    +0.12 (0 %)    +0.12 (0 %)
864    16  +0.05 (0 %)    +0.03 (0 %)    +0.03 (0 %)    +0.08 (0 %)    +0.12 (0 %)    +0.12 (0 %)
=====  ==  =============  =============  =============  =============  =============  =============

Mode 0 on the same codewords has gaps of +0.08, +0.09, +0.13 and +0.49 dB at E = 216 and
+0.15, +0.11, +0.02 and +0.12 dB at E = 864 for c = 2, 4, 8 and 16. The same run sent 4,000
DCIs at c = 16 through BP with the BP target's settings at the release's SCL BLER 1e-3
points (-0.20 dB at E = 216 and -6.62 dB at E = 864). The share of them that BP resolves and
the mean iterations of those resolved are given in the following table, with the shift that
nearly every job took.

==========  ====================  ====================
M           E = 216               E = 864
==========  ====================  ====================
Mode 0      81.4 %, 5.72 (s 0)    49.1 %, 8.81 (s 0)
4           90.2 %, 5.17 (s 3)    83.1 %, 7.00 (s 2)
6           92.5 %, 4.92 (s 2)    81.0 %, 7.20 (s 1)
8           92.5 %, 4.92 (s 2)    81.0 %, 7.20 (s 1)
10          91.6 %, 4.85 (s 1)    81.0 %, 7.20 (s 1)
12          91.6 %, 4.85 (s 1)    48.1 %, 8.72 (s 0)
16          91.5 %, 4.85 (s 1)    48.1 %, 8.73 (s 0)
==========  ====================  ====================

Every M from 4 to 10 keeps the gap at c = 4, 8 and 16 within 0.13 dB, except M = 10 at
E = 864 and c = 4, and the differences among them are within the spread of 2,000 codewords
a point. M = 12 and 16 lose up to 0.24 dB because their larger gains clip the sums, at
c = 4 and E = 864 at 31/16 nats with s = -2. BP at E = 864 sets the choice. With M = 4 a
job at c = 16 takes s = 2, which clips at 7.75 nats as mode 0 does at c = 4, and BP
resolves 83.1 %. With
M = 6 to 10 it takes s = 1 and clips at 3.9 nats, and BP resolves 81.0 %, close to the
80 % of the BP target. With M = 12 and 16 it takes s = 0, as mode 0 does at c = 16, and BP
resolves less than half. The reset value of M is therefore 4.

With M = 4 no job at these points has s at an end of its range, c = 2 included, so -2 to
+4 spans the demapper scales 2 to 16 at the BLER 1e-2 points of E = 216 and 864. A larger M
moves c = 2 to the lower end (gain 4), where the mean magnitude of the sums lies below M/2.

``make quant`` measures the targets at the reset value on 4,000 codewords a point. The
following table gives the gaps at BLER 1e-2 in dB of the adaptive mode and, in parentheses,
of mode 0 on the same codewords. Linked is a pair of E = 864 candidates of one codeword with
independent noise, and mode 0 at c = 16 and E = 108 does not reach BLER 1e-2 below 4.0 dB.

==  ===============  ===============  ===============  ===============
c   E = 108          E = 216          E = 864          Linked E = 864
==  ===============  ===============  ===============  ===============
2   +0.02 (-0.00)    +0.04 (+0.04)    +0.17 (+0.17)
4   +0.02 (-0.01)    +0.05 (+0.02)    +0.05 (+0.05)    +0.10 (+0.10)
8   +0.03 (+0.24)    +0.05 (+0.05)    +0.09 (+0.06)
16  +0.03 (none)     +0.03 (+0.42)    +0.07 (+0.19)    +0.05 (+0.21)
==  ===============  ===============  ===============  ===============

At c = 16 the same run finds the adaptive mode's SCL BLER 1e-3 point at -0.16 dB (E = 216)
and -6.62 dB (E = 864) with 100,000 codewords a point, and there BP resolves 90.5 % and
82.8 % of 20,000 sent DCIs with 5.14 and 7.00 iterations (81.5 % and 49.2 % in mode 0).
Near BLER 1e-2 every job at E = 864 takes one shift, s = 0 at c = 4 and s = 2 at c = 16,
and at E = 216 the jobs split about 70 to 30 between two neighbouring shifts. Only E = 108 at
c = 16 reaches an end of the range: 64 % of its jobs take s = 4, where about 8 % of the
bytes already saturate at 127, and its gap stays at +0.03 dB.

``make far`` also runs its noise-only candidates in the adaptive mode at c = 16 (the same
seeds, 20,000 candidates a point). SCL's upper estimate is L R 2^-24 at every point and BP's
is at most 4.7e-9 a candidate, 6.2e-9 in the list mode. SCL reported one candidate of
uniform bytes at E = 108 in each termination mode, within the bound of two of section 6.6,
and BP reported none. ``make far-weak`` in the adaptive mode reports no slot at its 3,420
points.

5. Code construction
====================

5.1 Frozen set
--------------

The frozen set follows TS 38.212 sections 5.3.1.2 and 5.4.1.1. The reliability sequence
restricted to positions below N is scanned from the least reliable end. Positions
pre-frozen by rate matching are frozen first: for puncturing, the u-positions J(k) for k
< N - E, and also every u-position below ceil(3N/4 - E/2) when E >= 3N/4, or below
ceil(9N/16 - E/4) otherwise; for shortening, the u-positions J(k) for k >= E. Of the
remaining positions, the K most reliable carry information (K + n_PC for UCI), and the rest
are frozen. For UCI the rate-matching mode and the pre-frozen set are chosen with K_r, without
the n_PC bits, as the standard does.

5.2 Tables
----------

Code construction writes three tables into an engine's next-job buffer. They are given in
the following table.

=========  ================  =============================================================
Table      Entries           Content
=========  ================  =============================================================
Frozen     N/16 rows of 16   Bit b of row r is 1 when u-position 16r + b is frozen
Info       K entries         Entry j is the j-th information position in increasing
                             u-position order (decoding order)
Constant   1 entry           24-bit initial parity accumulator
=========  ================  =============================================================

One write carries four 33-bit lanes, either frozen rows 4g to 4g + 3 of group g (one row in
bits 15:0 of each lane) or info entries 4g to 4g + 3, and the constant goes in bits 23:0 of
lane 0. Rows at or past N/16 and entries at or past K are ignored by the engine, so N = 512
and K = 164 take N/64 + ceil(K/4) + 1 = 50 writes.

An info entry has 33 bits: bit 32 ``IS_CRC``, bits 31:24 ``INDEX`` and bits 23:0
``COLUMN``. The DL input-bit interleaver of TS 38.212 section 5.3.1.1 (I_IL = 1, used for
DCI and PBCH) places bit c_PI(j) at information position j. When PI(j) < A the entry
carries a payload bit: ``INDEX`` = PI(j) and ``COLUMN`` is the CRC column of payload bit
PI(j). Otherwise it carries parity bit t = PI(j) - A: ``IS_CRC`` = 1, ``INDEX`` = t and
``COLUMN`` = 0.

The parity bits p_0 to p_23 of CRC24C are linear in the payload. With p_t the coefficient of
x^(23 - t) of the parity polynomial, the column of payload bit a_i has bit t equal to the
coefficient of x^(23 - t) in x^(A + 23 - i) mod g_CRC24C(x). The constant is the parity of the
all-zero payload: for DCI it is the contribution of the 24 leading ones, the sum of x^m mod
g_CRC24C(x) for m = A + 24 to A + 47, and for PBCH it is 0.
For any payload, p = constant XOR the columns of the payload bits that are 1.

For DCI, parity bits 8 to 23 are scrambled with the RNTI: the transmitted bit is
p_t XOR RNTI[23 - t], RNTI bit 15 being its most significant bit.

6. SCL decoding
===============

6.1 Tree and leaf nodes
-----------------------

The decoder follows the successive-cancellation order on the code tree of the frozen
mask. A node covers u-positions s to s + Nv - 1 and is classified in this order:

1. Rate-0: every position frozen, any size.
2. Rate-1: every position information, Nv <= 32.
3. Repetition: every position frozen except the last, 2 <= Nv <= 32.
4. SPC: every position information except the first, 4 <= Nv <= 32.
5. Otherwise the node is split into its left and right halves, left first.

A node of one position is Rate-0 or Rate-1. The leaf decision is made on the node's
input LLR vector alpha (Nv values) in the codeword domain of the node, and the u-domain
bits of a Rate-1 or SPC node are the polar transform of its codeword-domain decisions.

6.2 f and g
-----------

The left child's LLRs are f(a, b) = sign(a) sign(b) min(abs(a), abs(b)) of the pair (a, b) =
(alpha_i, alpha_(i+Nv/2)). The right child's LLRs are g(a, b, beta) = b + a when the left
child's codeword-domain partial sum beta_i is 0, and b - a when it is 1, saturated to
-127 to 127. Channel LLRs enter the root sign-extended to 8 bits.

6.3 Paths and metrics
---------------------

The decoder keeps up to L paths in slots 0 to L - 1. A job starts with one path in slot 0,
metric 0 and an offset register OFS = 0. The splits double the number of paths until the
list holds L, and the list never shrinks during a job. Each path is alive or dead
(section 6.6), and a dead path is decoded, updated and sorted exactly as an alive one. A
decision that disagrees with the hard decision of its LLR alpha adds abs(alpha) to the
path's metric. Every metric update of the paths in the list computes, for path p with
cost D,

    M_p <- min(1023, M_p - OFS + D)

and then sets OFS to 0. After every sort OFS is set to the metric of the first survivor,
which is the smallest, so the normalization is folded into the next update and
M_p - OFS is never negative. The record's ``METRIC`` is M_p - OFS of the chosen path plus
the sum of the values that OFS took after the job's sorts, saturated at 1023, so the
normalization is added back.

6.4 Splits and the sorter
-------------------------

A split step gives every path p in the list two candidates with indices 2p (keep) and
2p + 1 (the alternative), each with value min(1023, M_p - OFS + D). The sorter orders the
candidates by (value, index), so ties go to the lower index, and the first
min(L, number of candidates) of them survive. The order never depends on the alive masks.
Survivor j takes slot j, copies its parent's decided bits, partial sums, LLR pointers,
parity accumulator and alive mask, applies its own decision, and takes the candidate value
as its metric. OFS becomes the value of survivor 0. Every split step is one sort.

6.5 Leaf rules
--------------

The leaf rules are given in the following table, for each path in the list and with alpha
that path's node LLRs. Positions are ordered by reliability, abs(alpha) ascending with ties to the
lower position; i_1 is the least reliable and i_t the t-th.

============  =================================================================================
Leaf          Rule
============  =================================================================================
Rate-0        All bits 0. One update with D = sum of abs(alpha_i) over alpha_i < 0. No sort.
Rate-1        Bits = hard decisions (no cost). Then for t = 1 to min(L - 1, Nv), one split
              step: keep, or flip bit i_t with D = abs(alpha_(i_t)).
Repetition    One split step: all zeros with D = sum of abs(alpha_i) over alpha_i < 0 (index 2p),
              all ones with D = sum of alpha_i over alpha_i > 0 (index 2p + 1).
SPC           Bits = hard decisions; if their parity is odd, bit i_1 is flipped with one update
              D = abs(alpha_(i_1)). Then for t = 2 to min(L, Nv), one split step: keep, or flip
              bits i_t and i_1 with D = abs(alpha_(i_t)) + abs(alpha_(i_1)) when bit i_1 equals its
              hard decision, or D = abs(alpha_(i_t)) - abs(alpha_(i_1)) when it does not.
============  =================================================================================

With L = 1 the same rules apply: a Rate-1 node takes no split, an SPC node takes only its
parity update, and a repetition node keeps the better of its two candidates, zeros on a tie.

6.6 Distributed CRC
-------------------

Each path carries a 24-bit parity accumulator, initialized to the constant of section 5.2,
and an alive mask. The mask of a DCI job has one bit for each of its RNTIs, and that of a
PBCH job has one bit. Every bit is set when the job starts. A path is alive while its mask
holds a set bit and dead when the mask is empty.

When a leaf completes (after its last split or update), every path in the list takes the
leaf's information bits in increasing u-position order with their info entries. A payload
bit that is 1 XORs its ``COLUMN`` into the accumulator. Each parity bit t of the leaf is then
compared with accumulator bit t, after all payload bits of the leaf are folded. The
interleaver places every parity bit after the payload bits that it covers, so this equals a
check at the bit. A mismatch clears mask bits as given in the following table.

=================  ===================================  ==================================
Job                Parity bits                          A mismatch clears
=================  ===================================  ==================================
PBCH               0 to 23                              the whole mask
DCI                0 to 7                               the whole mask
DCI                8 to 23                              bit r for every RNTI r for which
                                                        the bit differs from accumulator
                                                        bit t XOR RNTI_r[23 - t]
=================  ===================================  ==================================

A path dies at the check that empties its mask. A dead path keeps its slot, its metric and
its place in every later sort, and its children copy its empty mask, so a dead path never
becomes alive again. Which paths the list holds therefore depends on the metrics alone, and
every parity bit that the list meets before the end tests the paths instead of choosing
among them. Each path alive at the end has passed all 24 parity bits with the RNTI that it
holds, so a candidate of noise alone with R RNTIs ends with at most L R 2^-24 alive (path,
RNTI) pairs on average.

A design that meets this allowance still reports now and then: 120,000 noise-only candidates
at L = 8 and R = 4 expect 0.23 reports. ``make far`` therefore judges the reports seen of each
engine and termination mode against the count that the allowance gives for all candidates of
the run. They pass when they are at most the 99 % Poisson bound of that count, the smallest k
with P(X <= k) >= 0.99 for a Poisson count X of that mean (two in the example above, and one
for BP's 2^-22 on the same candidates). The upper estimate of each point must also lie within
the allowance.

The job ends at once as not found when no path in the list is alive. This is tested after
the check of every leaf and after every sort, because a sort can fill the list with the
children of dead paths when their values are smaller than those of every child of the
alive paths. No later sort, check or final selection is made.

6.7 Final selection
-------------------

After the last leaf the alive path with the smallest metric is chosen, the lowest slot on a
tie. A dead path is never chosen, even when its metric is smaller. The matched RNTI of a
DCI is the lowest index of the chosen path's alive mask. The payload a_0 to a_(A-1)
(A = K - 24) is de-interleaved by ``INDEX``. The CRC unit recomputes CRC24C of the payload
(with the 24 leading ones for DCI) and compares it with the decided parity bits, descrambled
with the matched RNTI for DCI. A match reports the payload as found. A mismatch reports not
found and counts an internal error.

7. BP decoding
==============

The BP pass follows the scaled min-sum formulation of the survey of belief-propagation
decoding of polar codes, on the factor graph of x = u G_N with G_N the n-fold Kronecker
power of F = [[1, 0], [1, 1]] and no bit reversal. Every rule below is bit-exact, so the
model and the RTL give the same messages, decisions and iteration counts.

7.1 Factor graph and messages
-----------------------------

The graph has stages 1 to n + 1, with the u-positions at stage 1 and the code bits at stage
n + 1. Stage s (1 to n) holds N/2 processing elements. The element of stage s for position i
with bit s - 1 of i clear connects nodes (s, i) and (s, i + h), h = 2^(s - 1), on its left to
nodes (s + 1, i) and (s + 1, i + h) on its right. Each node carries a leftward message L and
a rightward message R, both 7-bit signed and saturated to +/-63 by ``sat``.

The scaled check function is g(a, b) = sign(a) sign(b) ((min(\|a\|, \|b\|) * c + 8) >> 4), with
c = ``BP_SCALE`` (1 to 16) of the descriptor. The rounding is on the magnitude, so a message
of magnitude 1 survives any scale of 8/16 or more, and c = 16 gives plain min-sum. With a and b
the left nodes and c, d the right nodes of one element, the four outputs are:

===========  ===================================================
Message      Rule
===========  ===================================================
L(s, i)      sat(g(L(s+1, i), L(s+1, i+h) + R(s, i+h)))
L(s, i+h)    sat(g(R(s, i), L(s+1, i)) + L(s+1, i+h))
R(s+1, i)    sat(g(R(s, i), L(s+1, i+h) + R(s, i+h)))
R(s+1, i+h)  sat(g(R(s, i), L(s+1, i)) + R(s, i+h))
===========  ===================================================

The inner sums are formed at full width before the magnitude is taken, so their saturation
does not matter. Stage n + 1 holds the channel: L(n+1, i) is the shifted channel LLR of
position i and never changes. Stage 1 holds the prior: R(1, i) is +63 at a frozen position and
0 at an information position and never changes. Every other message is 0 when the job starts.

7.2 Input shift
---------------

The 6-bit channel LLR y of the store enters BP as sign(y) ((\|y\| + r) >> k), with k =
``BP_SHIFT`` (0 to 2) and r = 2^(k - 1) for k > 0 and 0 for k = 0. The shift leaves headroom
below the message limit, because clipped channel LLRs set the error floor. The rounding is
symmetric, so a shift of 2 maps +/-1 to 0 and a shift of 1 keeps them. When every shifted
LLR of the codeword is 0 the pass ends at once as a miss (``BP_ITERS`` 0, class not run) and
the job goes to SCL, which loads the unshifted LLRs, because an all-zero input decodes to the
all-zero codeword and that passes the PBCH CRC. Weak inputs that keep some nonzero LLRs
decide the same word, and the CRC test of section 7.4 fails it for PBCH.

7.3 Schedule
------------

One iteration is a leftward sweep that computes L at stage s from stage s + 1 for s = n down
to 1, followed by a rightward sweep that computes R at stage s + 1 from stage s for s = 1 to
n. The leftward sweep uses the R messages of the previous iteration (0 in the first), and the
rightward sweep uses the L messages of the same iteration. The 128 processing elements are
folded across stages: a stage takes one pass for N up to 256 and two for N = 512, and an
iteration takes at most 2n (ceil(N/256) + 3) cycles.

7.4 Decisions and checks
------------------------

At the end of iteration t the engine forms the hard decisions u_t(i) = 1 when L(1, i) < 0 at
an information position (0 at a frozen position) and x_t(i) = 1 when L(n+1, i) + R(n+1, i) <
0; a value of 0 decides 0. Three tests follow, in a checker that overlaps the next iteration:

1. G-matrix test: u_t G_N equals x_t at every position.
2. CRC test: with the info table of section 5.2, the parity p = constant XOR the columns of
   the payload bits of u_t that are 1 is compared with the parity bits that u_t carries. PBCH
   passes when all 24 agree and the K bits of u_t on the information positions are not all
   0. A DCI RNTI r (index 0 to ``RNTI_CNT`` - 1) passes when bits 0 to
   7 agree and bit t of 8 to 23 agrees with p_t XOR RNTI_r[23 - t]. The test passes when some
   RNTI passes, and the matched RNTI is the lowest passing index.
3. Flip count f_t: the number of information positions where u_t differs from u_(t-1). For t
   = 1 it is K.

7.5 Termination
---------------

After the tests of iteration t the first rule of the following table that holds ends the
pass. ``TERM`` is the descriptor's termination mode, and S, O and P are the registers
``BP_STABLE``, ``BP_OSC`` and ``BP_NOPROG``; a threshold of 0 turns its rule off.

============  =============================================================================
Class         Condition at iteration t
============  =============================================================================
Resolved      The CRC test passes on a qualified word (below). G-matrix mode and both
              mode: the G-matrix test passes as well.
Converged     G-matrix mode: the G-matrix test passes (the CRC test has failed). Any mode:
              the stable count reaches S.
Oscillation   The oscillation count reaches O.
Unconverged   t equals ``BP_ITER``, or the no-progress count reaches P.
============  =============================================================================

A word u_t is qualified when the G-matrix test passes or when t >= 2 and f_t = 0, so the
word of the first iteration is qualified only by the G-matrix test. The rule holds in every
mode, and in the G-matrix and both modes the G-matrix test already qualifies the word. A
CRC pass of a word that is not qualified does not end the pass. Both qualifying tests are
independent of the CRC, so only qualified words are tested against it. A candidate of noise
alone runs 9.3 to 10.3 iterations on average (``make far``), and testing the word of each with
R RNTIs would report a false DCI at about 10 R 2^-24 a candidate, more than BP's share of at
most 2^-22. The figures that chose the rule are given in section 7.6.

The counts start at 0 with the job and are updated at every iteration before the rules are
taken. The stable count is incremented when f_t = 0 and cleared otherwise. The oscillation
count is incremented when t >= 3, f_t > 0 and u_t equals u_(t-2) on the information positions,
and cleared otherwise. The no-progress count is cleared at t = 1 and whenever f_t is smaller
than every earlier flip count of the job, and incremented otherwise. ``BP_ITERS`` is t.

A resolved pass de-interleaves the payload of u_t by ``INDEX`` and sends it through the CRC
unit's final check with the matched RNTI (section 6.7) before it is reported, so BP never
reports a payload whose CRC fails; a final-check mismatch makes the pass a miss of class
converged and counts an internal error. Every miss goes to the SCL queue of its ring with
its class and iteration count, which its record reports. The BP watchdog counts cycles from
the job's acceptance; when it reaches ``WDOG_BP`` the engine abandons the job, which goes to
SCL with class watchdog and the iterations completed.

7.6 Choice of the qualifying test
---------------------------------

Three qualifying tests were measured on the bit-exact model with the BP target's settings
(``TERM`` CRC, ``BP_ITER`` 20, ``BP_SCALE`` 14, registers at reset), DCI with K = 64 on QPSK
over AWGN at the Es/N0 where list-8 SCL reaches BLER 1e-3, on the same 20,000 DCIs for each
test (``make bp-target``). The results are given in the following table.

=================  ===================  ===================
Qualifying test    E = 216 (-0.20 dB)   E = 864 (-6.62 dB)
=================  ===================  ===================
G or unchanged     92.3 %, 4.91         82.1 %, 6.91
G only             89.6 %, 4.86         79.0 %, 6.85
Unchanged only     92.2 %, 5.76         81.9 %, 7.70
=================  ===================  ===================

Each cell gives the share of DCIs that BP resolves and the mean iterations of those
resolved. G or unchanged is the rule of the block because it resolves the most DCIs at
both E with nearly the iterations of G only, which falls below the 80 % of the BP target
at E = 864, while unchanged only takes about 0.8 iterations more. The points are those of
list-8 SCL with the dead marks of section 6.6.
Its false-report estimate, the distinct words whose CRC BP tested
times R 2^-24, is at most 2.5e-8 a candidate of noise alone against the 2^-22 (2.4e-7)
of BP's share, with four RNTIs at E = 108, 216 and 864 (``make far``, 20,000 candidates a
point of each noise source).

The qualifying tests do not stop the all-zero PBCH word. With few nonzero channel LLRs the
check function gives L = 0 at every information position, so iterations 1 and 2 both decide
the all-zero word, which is unchanged at t = 2 (or passes the G-matrix test) and passes
CRC24C without leading ones or scrambling on any input. The CRC test therefore fails a PBCH word whose K information bits
are all 0, in every attempt and termination mode, and the job goes on as after any CRC
failure. SCL does not apply the rule, so a MIB whose encoded word is all zero (probability
2^-32) is decoded by SCL. DCI needs no such rule, because its leading ones and RNTI
scrambling make the all-zero word fail. The model's weak-input sweep (``python3 -m
tmg_model.far_weak --short`` in ``dv/model``, 100 slots a source, BP_SHIFT 0 to 2, single
pass and list mode) reports no PBCH slot with the rule, against 48 of 100 slots of K + 8
values of +/-1 and +/-2 at BP_SHIFT 0 and 46 of 100 AWGN slots at -20 dB Es/N0 at
BP_SHIFT 2 without it (single pass, ``TERM`` CRC).

8. Memories
===========

Arrays over 4,096 bits go through the RAM wrapper to an ASAP7 macro; smaller arrays are
registers behind the same wrapper. The memories are listed in the following table.

=========================  =========================  =====================================
Memory                     Size                       Implementation
=========================  =========================  =====================================
Channel LLR store          256 rows x 104 bits        ``fakeram_256x128``, SECDED per row
DMA read buffer            128 beats x 128 bits       two ``fakeregfile_128x64``
Rate-recovery accumulator  16 banks x 32 x 10 bits    registers
BP message banks           16 x 512 x 7 bits, u and   registers
                           x 2 x 512 bits, channel
                           512 x 6 bits
SCL LLR memory             8 paths x 4,096 bits       registers
SCL tables                 two sets (active, next)    registers
BP tables                  two sets (active, next)    registers
Occasion group table       48 x 165 bits              registers, matched in parallel
Outcome cache              48 x 256 bits              ``fakeram7_64x256``, SECDED per entry
Reliability sequence       1,024 x 10 bits            generated constant table
=========================  =========================  =====================================

The store holds slot s, row r at address 32s + r. A row holds the channel LLRs of codeword
positions 16r to 16r + 15, position 16r + b in data bits 6b + 5 to 6b. The SECDED code is
defined in ``rtl/common/README.rst``.

The SCL LLR memory holds, for each path and tree stage, one physical block. A path writes
only its own block, and a pointer memory maps (path, stage) to the block that the path reads.
After a sort each survivor copies its parent's pointers, so no LLR moves. No live path's
pointer refers to a block that was overwritten after the pointer was set.

9. Unit interfaces
==================

Internal streams use valid and ready, with the payload held stable while valid is high and
ready is low. The job and result buses use the field positions ``J_*`` and ``Q_*`` of
``rtl/include/tmg_defs.vh``.

9.1 DMA clients
---------------

A read client sends a request (``addr``, ``bytes``) and receives ceil(bytes/16) beats in
order. Beat i holds buffer bytes 16i to 16i + 15, byte 16i + m in data bits 8m + 7 to 8m,
and bytes past the end are 0. ``rsp_err`` is valid with ``rsp_last`` and holds the first
non-OKAY response of the request, or OKAY. Every request delivers all of its beats, so a
client that abandons a job still takes them. A write client sends a request (``addr``,
16-byte aligned, and ``beats``) followed by its beats with strobes, and receives one response
holding the first non-OKAY ``BRESP`` of the request's bursts. The read clients, highest
priority first, are high-priority descriptors, LLRs, normal descriptors and UCI payloads; the
write clients are records and UCI output.

9.2 Scheduler, rate recovery and store
--------------------------------------

The scheduler starts rate recovery with a slot, the buffer addresses, E, log2 N, K and the
link flag, and receives a done with the read status and the empty flag of section 4.4. A start stays
offered until it is taken, also when its job is aborted meanwhile, and a job's result leaves
the scheduler only after the done of every start it was given, so no LLR read of a reported
job is in flight. Rate recovery writes store rows (slot, row, 96 data bits). Each engine
loader reads rows (slot, row) and receives, ``STORE_RD_LATENCY`` cycles after its request is
accepted, the corrected data with corrected and uncorrectable flags.

9.3 Code construction and engines
---------------------------------

The scheduler asks code construction for a target engine's tables when that engine's
next-job buffer is free. Code construction writes the tables through one write port (target,
table select, group address, four 33-bit lanes) and signals done. The scheduler then offers
the job to the engine (slot, list size, log2 N, K, type, RNTI count and RNTIs) only when the
job's slot is full. Accepting the job swaps the engine's next and active table sets. The
engine returns one result per accepted job (status, found, RNTI index, metric, payload),
including an aborted one.

10. Budgets
===========

The SCL latency target is at most 1,200 cycles from the last LLR stored to the decision for
N = 512, K = 164, L = 8, with BP off. That budget is split as follows: channel copy 32, f
and g steps 206, 124 splits at 4 cycles 496, leaf work 260, final selection and check 20,
1,014 cycles in all. The occasion target is 48 candidates within 61,440 cycles.

11. BP list mode
================

In the list mode a BP pass that misses is followed by further BP attempts on the same
store slot, each on the channel LLRs with a pseudo-random perturbation added, until one
attempt resolves the job or the attempts run out. Only then does the job go to SCL. The
mode raises the share of codewords that BP alone decodes, so fewer transmitted words need
an SCL decode and their decisions come earlier. It does not shorten a blind-search
occasion. BP is the occasion's bottleneck, noise-only candidates reach SCL whatever BP
does, and every attempt that a noise candidate takes adds a BP pass. Firmware therefore
enables the mode per job, typically for PBCH, linked candidates and other jobs that are
likely to carry a codeword, and the gate of section 11.4 keeps noise candidates from taking
attempts.

11.1 Settings
-------------

The descriptor field ``BP_LIST`` gives the number of extra attempts, 0 to 3, and 0 is the
single pass of section 7. The field is used only when ``BP_EN`` is 1, for DCI and PBCH jobs.
A job with ``BP_EN`` 1, ``BP_LIST`` above 0 and ``LIST`` below 2 (L = 1 or 2) is rejected
with ``ERR_BP``, because BP's share of the false-report budget scales with L (section 11.7).
``BP_LIST`` is one of the BP settings of the occasion group key. Three registers of the
interface specification (section 3.6) serve the mode: ``BP_AMP`` holds the perturbation
amplitude in 1/16 steps, ``BP_SEED`` the generator seed, and ``BP_GATE`` the gate fields
``FLIPS``, ``CONV`` and ``OSC``. The engine samples them when it accepts a job.

11.2 Attempt loop
-----------------

Attempt 0 is the single pass of section 7, with the all-zero input rule of section 7.2.
When attempt a misses with class converged, oscillation or unconverged, a is below
``BP_LIST`` and the gate allows it, attempt a + 1 starts. It reloads the slot through the BP
loader (N/16 rows, SECDED checked, in the store's round robin like any load), adds the
perturbation of section 11.3 to the 6-bit channel LLRs, applies the input shift of section
7.2 and clears every message. It then runs as a pass of section 7 with the job's
``BP_ITER``, ``BP_SCALE``, ``TERM`` and qualifying rule. The counts of section 7.5 start
again, so the first iteration of an attempt has no previous word and is never counted as
unchanged, and its flip count is K. The all-zero input rule does not apply after attempt 0.

The attempt that resolves the job reports as a single pass does, with its own iteration
count. When every attempt that ran has missed, the job goes to SCL, which loads the
unperturbed LLRs. ``BP_ITERS`` and ``BP_CLASS`` of the record describe the last attempt,
and ``BP_EXTRA`` gives the number of attempts run after attempt 0 (an attempt has run once
its reload has started). The iteration trace of the BP engine gives one beat per iteration
of every attempt, in order, with the attempt number beside the iteration number, which
counts from 1 in each attempt.

The BP watchdog restarts at each attempt's reload. An expiry ends BP at once with class
watchdog, and no further attempt starts. An abort at any attempt ends the job as it does a
single pass.

11.3 Perturbation
-----------------

Attempt a (1 to 3) adds d(S, a, i) to the channel LLR of codeword position i (0 to N - 1,
store row r lane l being i = 16r + l) and saturates the sum to +/-31, except at the fixed
positions of section 11.5, which keep their values. S is ``BP_SEED`` and A is ``BP_AMP``.
With rotl16(v, k) the 16-bit rotation of v left by k and all sums modulo 2^16, d is formed
as follows::

    v0 = {5'b0, a[1:0], i[8:0]} ^ S
    v1 = (v0 + rotl16(v0, 5)) ^ 16'h9E37
    v2 = (v1 + rotl16(v1, 9)) ^ 16'h79B9
    v3 = (v2 + rotl16(v2, 3)) ^ 16'h7F4A
    u1 = v3[3:0] ^ v3[11:8]
    u2 = v3[7:4] ^ v3[15:12]
    t  = u1 + u2 - 15
    d  = sign(t) ((|t| A + 8) >> 4)

The value depends only on the seed, the attempt and the position, so a retried job repeats
the same attempts and the model predicts every attempt exactly. A counter-based hash needs
no state, so the loader forms the 16 values of a row in the cycle that the row arrives. Over
the 2^16 inputs u1 and u2 are close to uniform on 0 to 15, so t is close to triangular on
-15 to +15 with mean 0 and standard deviation about 6.5, and \|d\| is at most 29 (A = 31).
At the reset amplitude of 2/16, d lies in -2 to +2 and is 0 at about 37 % of the positions,
against a mean received LLR magnitude of about 17, 8 and 3 at E = 108, 216 and 864 at the
operating points of section 11.4.

11.4 Gate
---------

An extra attempt after a miss of attempt a starts only when:

* attempt a ended converged and ``CONV`` is 1, or
* attempt a ended in oscillation and ``OSC`` is 1, or
* attempt a ended unconverged and the smallest flip count of attempt a (the count that the
  no-progress rule tracks, K at the first iteration) is at most ``FLIPS``.

The gate was chosen on the bit-exact model from the endings of the first attempt, for DCI
with K = 64, four RNTIs and the BP target's settings (``TERM`` CRC, ``BP_ITER`` 20,
``BP_SCALE`` 14, BP registers at reset), at the Es/N0 where the model's list-8 SCL with the
dead marks of section 6.6 reaches BLER 1e-2: +3.07 dB at E = 108, -0.84 dB at E = 216 and
-7.27 dB at E = 864, QPSK over AWGN (10,000 codewords a point). The endings are given in the
following table as a share of 5,000 sent DCIs or 5,000 noise-only candidates at each point,
and, for sent DCIs, the share of each ending that an attempt 1, 2 or 3 run without the gate
resolves at ``BP_AMP`` 2 (``make bp-list-study``).

===========================  ================  ================  =======  =======  =======
First attempt ended          DCI E = 216       DCI E = 864       Noise    Noise    Noise
                             (resolved later)  (resolved later)  E = 108  E = 216  E = 864
===========================  ================  ================  =======  =======  =======
Converged                    3.36 % (29 %)     2.32 % (27 %)     1.56 %   0.08 %   0
Oscillation                  0.48 % (50 %)     0.32 % (56 %)     0.04 %   0        0
Unconverged, flips 0 to 4    5.32 % (31 %)     4.00 % (30 %)     7.98 %   0.36 %   0.02 %
Unconverged, flips 5 to 8    2.74 % (34 %)     2.58 % (29 %)     15.60 %  1.06 %   0.02 %
Unconverged, flips 9 to 16   4.74 % (38 %)     4.70 % (40 %)     56.80 %  18.92 %  5.10 %
Unconverged, flips 17 to 24  4.66 % (40 %)     20.60 % (39 %)    17.50 %  65.18 %  68.50 %
Unconverged, flips 25 up     0.72 % (36 %)     6.00 % (33 %)     0.52 %   14.40 %  26.36 %
===========================  ================  ================  =======  =======  =======

Every ending that a transmitted DCI reaches is also reached by noise, and a perturbed
attempt rescues about a third of the misses of any ending. The flip count separates the two
only at its low end. At E = 864 the first attempt misses 40 % of the transmitted DCIs, and
two thirds of those misses end unconverged with 17 or more flips, where 95 % of the noise
candidates also end. No gate of this form both rescues them and keeps noise candidates below
0.25 extra attempts. The study evaluated every setting with ``BP_AMP`` 1, 2, 3, 4, 6, 8 and
12 and ``FLIPS`` 0 to 64 on the same candidates. The best figures at each amplitude are given
in the following table (``make bp-list-study``, ``BP_SEED`` 0xACE1). The E = 216 and E = 864
columns give the reduction of the DCIs handed to SCL against the single pass, with the mean
iterations of a resolved DCI counting every attempt, and the extra columns give the mean
extra attempts of a noise candidate.

===========================  ==============  ==============  =======  =======  =======
Gate                         E = 216         E = 864         Extra    Extra    Extra
                             (iterations)    (iterations)    E = 108  E = 216  E = 864
===========================  ==============  ==============  =======  =======  =======
AMP 12, FLIPS 0              0.0 % (5.77)    0.0 % (8.06)    0.007    0        0
AMP 1, FLIPS 4, CONV, OSC    9.6 % (6.34)    3.2 % (8.54)    0.158    0.005    0
AMP 2, FLIPS 3, CONV, OSC    10.1 % (6.35)   3.4 % (8.57)    0.105    0.004    0
AMP 2, FLIPS 4, CONV, OSC    11.2 % (6.42)   3.8 % (8.64)    0.145    0.005    0
AMP 2, FLIPS 6, CONV, OSC    13.7 % (6.57)   4.8 % (8.80)    0.250    0.009    0
AMP 3, FLIPS 4, CONV, OSC    12.3 % (6.46)   2.8 % (8.48)    0.130    0.005    0
AMP 3, FLIPS 6, CONV, OSC    14.4 % (6.59)   3.6 % (8.61)    0.236    0.009    0
AMP 4, FLIPS 6, CONV, OSC    14.1 % (6.60)   2.1 % (8.36)    0.220    0.009    0
AMP 6, FLIPS 6, CONV, OSC    11.9 % (6.44)   0.6 % (8.14)    0.215    0.008    0
AMP 2, FLIPS 24, CONV, OSC   33.4 % (7.51)   28.4 % (11.14)  2.972    2.253    1.691
===========================  ==============  ==============  =======  =======  =======

No setting meets the three targets together. At E = 864 the single pass alone already takes
about 8.06 iterations a resolved DCI at this point (first row, whose gate lets through only
unconverged attempts with no flip and rescues none there), and every extra attempt adds to
it, so no gate meets the limit of 8 there. The choice therefore maximizes the smaller
reduction under the noise limit alone. At ``BP_AMP`` 8 and above the attempts rescue almost
nothing at E = 864. This is the second reset setting. The first, ``BP_AMP`` 3 with the same
gate, was chosen at the operating points of the SCL rule without dead marks (-0.62 dB and
-6.82 dB), and the lower points of the dead marks moved the best amplitude. The reset gate
is now ``FLIPS`` 4 with ``CONV`` and ``OSC`` set, at ``BP_AMP`` 2. It gives the largest
reduction at E = 864 of the settings whose noise figure stays clear of the 0.25 limit.
``FLIPS`` 6 at the same amplitude gains 1 point at E = 864 but sits on the limit at E = 108
(0.250), where noise candidates end with the fewest flips, so it would fail the limit on
other candidates or after a small move of the operating point. The target of at least 30 %
fewer DCIs handed to SCL at E = 216 and 864 is not reached by any setting that meets the
noise limit, and the list mode at the reset registers misses it (section 11.8).

11.5 Fixed positions
--------------------

Punctured and shortened positions keep their values (0 and +31) in every attempt, so a
perturbation never invents information or overturns a known bit. The engine derives the
positions from N, E and K, never from the LLR values. With B = N/32, position i lies in
sub-block b = i / B at offset r = i mod B. With p the index of b in the sub-block interleaver
pattern of the standard's rate-matching clause (P(p) = b) and j = pB + r, position i is
fixed when:

* E < N and 16K <= 7E (puncturing) and j < N - E, or
* E < N and 16K > 7E (shortening) and j >= E.

No position is fixed when E >= N. K is the descriptor's K, payload and CRC bits included.

11.6 Store errors
-----------------

A correctable row on a reload is corrected and counted, as on any load. An uncorrectable
row on the reload of attempt a ends the BP pass with a store error that names the attempt,
and the scheduler retries the job from memory once, as for any BP store error. The retry
starts BP at attempt a, because the earlier attempts would only repeat their misses, which
the slot and the seed fix. The retried job's ``BP_ITERS``, ``BP_CLASS`` and ``BP_EXTRA`` are
therefore those of an undisturbed job, with ``RETRIED`` set. A second uncorrectable error
ends the job with ``ERR_ECC``, and its record has ``BP_ITERS`` 0, ``BP_CLASS`` not run and
``BP_EXTRA`` 0. A retry after BP has finished (an SCL store error or an SCL watchdog expiry)
goes to SCL and keeps the BP fields, ``BP_EXTRA`` included. A follower copies ``BP_EXTRA``
with the rest of its leader's outcome.

11.7 False reports
------------------

Every attempt tests CRCs, so BP's share of false reports grows with the attempts. BP is
allowed at most L R 2^-27 a candidate with R RNTIs, an eighth of SCL's L R 2^-24. The single
pass tests the CRC of about 0.105 distinct words a noise-only candidate (``make far``), R
0.105 2^-24. With a mean of m extra attempts, BP stays within its share when (1 + m) 0.105
is at most L/8. At L = 4 that allows m up to about 3.7, which ``BP_LIST`` = 3 cannot exceed.
At L = 1 and 2 it would fail for m above 0.19 and 1.4, hence the field check of section
11.1. ``make far`` runs the list mode with ``BP_LIST`` 3 at the reset registers on the
noise-only candidates of its single-pass points, followed by SCL with L = 4 and L = 8. It
judges the reports seen as in section 6.6, with L R 2^-27 for BP and L R 2^-24 for SCL at
each list size, and fails on a BP estimate above L R 2^-27.

The figures of ``make far`` for the list mode with ``TERM`` CRC, the mode with the larger
estimate, are given in the following table, for 20,000 candidates a point at the single
pass's points (the SCL BLER 1e-3 point of each E for AWGN, and LLR bytes drawn uniformly,
most of them saturated). Words tested is the mean number of distinct words whose CRC BP
tested over every attempt, and the BP estimate is that times R 2^-24 with R = 4, against
L R 2^-27 of 1.2e-7 at L = 4 and 2.4e-7 at L = 8.

=============  ===  ========  ==============  ============  ===========
Noise source   E    Es/N0     Extra attempts  Words tested  BP estimate
=============  ===  ========  ==============  ============  ===========
AWGN           108  +3.80 dB  0.155           0.0392        9.4e-9
AWGN           216  -0.20 dB  0.007           0.0020        4.8e-10
AWGN           864  -6.62 dB  0.000           0             0
Uniform bytes  108            0.629           0.1848        4.4e-8
Uniform bytes  216            0.017           0.0033        7.9e-10
Uniform bytes  864            0.001           0             0
=============  ===  ========  ==============  ============  ===========

BP reported no candidate in either termination mode (0 of 120,000 in each). SCL reported
one AWGN candidate at E = 864 with L = 4 and with L = 8 in both modes, as the single pass
does at that point. The judgement of section 6.6 allows one such report in 120,000
candidates at L = 4 (0.11 expected) and two at L = 8. Saturated noise at E = 108 takes
0.63 extra attempts, more than the
0.25 that the occasion budget allows for noise candidates at the operating point, because
its first attempts end with few flips more often. There the list mode tests 0.18 words a
candidate against (1 + m) 0.105 = 0.17 of the arithmetic above, because an attempt after a
low-flip ending tests about 0.13 words, more than the average first attempt. At that rate a
job that took all three extra attempts would test about 0.5 words, near the L = 4 limit of
L/8, so the margin of the field check rests on the gate keeping m well below 3.

11.8 Measured figures
---------------------

``make bp-list`` measures the mode at the reset registers, with ``BP_LIST`` 3 and the BP
target's descriptor settings, at the Es/N0 where the model's list-8 SCL reaches BLER 1e-2
(found by the same run's SCL sweep, 20,000 codewords a point), on 20,000 sent DCIs and
20,000 noise-only candidates at each point. The figures are given in the following table.

===========================  ============  ============  ============
Figure                       DCI E = 216   DCI E = 864   PBCH E = 864
===========================  ============  ============  ============
Es/N0 of SCL BLER 1e-2       -0.85 dB      -7.28 dB      -7.87 dB
Handed to SCL, single pass   22.39 %       41.50 %       40.95 %
Handed to SCL, list mode     19.98 %       40.17 %       39.35 %
Fewer handed to SCL          10.8 %        3.2 %         3.9 %
Iterations a resolved word   6.48          8.55          8.37
Same, single pass            5.84          8.06          7.82
False reports by BP          0             0             0
===========================  ============  ============  ============

The targets are at least 30 % fewer DCIs handed to SCL than the single pass and at most 8
iterations a resolved DCI counting every attempt, at E = 216 and 864, and PBCH has no
target. The reduction is missed at both E, as the study of section 11.4 predicts for any
gate that meets the noise limit. The iteration target is met at E = 216 and missed at
E = 864, where the single pass alone already exceeds it. Noise-only candidates at the
same points take the mean extra attempts given in the following table, against a limit of
0.25 at each E.

=========  ========  ===============  ==========================
E          Es/N0     Extra attempts   Iterations (single pass)
=========  ========  ===============  ==========================
108        +3.06 dB  0.142            11.05 (9.64)
216        -0.85 dB  0.005            9.61 (9.55)
864        -7.28 dB  0.000            9.21 (9.21)
=========  ========  ===============  ==========================

The operating points follow the model's SCL, so they move with any change to SCL's
decisions, and the run finds them again each time.
