.. ---------------------------------------------------------------------------
.. units.rst : port lists of the units
.. ---------------------------------------------------------------------------

=======================
Temagami-FEC unit ports
=======================

1. Conventions
==============

Every unit has ``clk`` and ``rst_n``, which are not repeated below. Flat buses carry one
field per lane, lane i in bits ``[W*i + W-1 : W*i]``. Widths are the names of
``rtl/include/tmg_defs.vh``. A group ``x_valid``, ``x_ready`` and payload forms one
valid/ready stream; a name ending in ``_pulse`` is high for one cycle.

2. tmg_regs
===========

The register file's ports besides APB are given in the following listing. ``*_base`` are
full byte addresses, ``*_size`` entry counts.

.. code-block:: verilog

   // APB slave: s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr[11:0],
   // s_apb_pwdata[31:0], s_apb_pstrb[3:0], s_apb_pprot[2:0], s_apb_prdata[31:0],
   // s_apb_pready, s_apb_pslverr
   output [ADDR_W-1:0]      hp_base, np_base, cq_base
   output [RING_SIZE_W-1:0] hp_size, np_size, cq_size
   output [RING_IDX_W-1:0]  hp_pi, np_pi, cq_ci
   output                   hp_enable, np_enable
   output                   hp_abort_pulse, np_abort_pulse
   output                   hp_setup_pulse, np_setup_pulse, cq_setup_pulse   // base or size written
   output [1:0]             bp_shift
   output [5:0]             bp_stable, bp_osc, bp_noprog
   output [BP_AMP_W-1:0]    bp_amp             // BP_AMP, list-mode amplitude
   output [BP_SEED_W-1:0]   bp_seed            // BP_SEED
   output [BP_FLIPS_W-1:0]  bp_gate_flips      // BP_GATE.FLIPS
   output                   bp_gate_conv, bp_gate_osc   // BP_GATE.CONV, BP_GATE.OSC
   output [QUANT_M_W-1:0]   quant_m            // QUANT_M.M, to rate recovery
   output [19:0]            wdog_bp, wdog_scl, wdog_uci
   output [SCL_EN_W-1:0]    scl_enable         // SCL_EN, never 2'b00
   output [31:0]            ecc_inject
   output                   irq
   input  [RING_IDX_W-1:0]  hp_ci, np_ci, cq_pi
   input                    hp_busy, np_busy, hp_drained, np_drained
   input                    hp_aborting, np_aborting, halted, fatal, cq_full
   input  [IRQ_W-1:0]       event_pulse        // bit positions IRQ_*_BIT
   input  [31:0]            ecc_corr_count, ecc_uncorr_count, ecc_first, internal_err_count,
                            wdog_count
   input                    inject_clear_pulse  // once-mode injection done: ARM to 0
   output                   clear_corr_pulse, clear_uncorr_pulse, clear_first_pulse,
                            clear_internal_pulse, clear_wdog_pulse

3. tmg_cmd
==========

The command processor's ports are given in the following listing. Its two descriptor read
clients and the record write client connect to the DMA.

.. code-block:: verilog

   // ring set-up and control from tmg_regs (names as above, inputs here)
   // status and events to tmg_regs (names as above, outputs here)
   // descriptor reads, client 0 = high priority, client 1 = normal
   output [1:0]             desc_rd_req_valid
   input  [1:0]             desc_rd_req_ready
   output [2*ADDR_W-1:0]    desc_rd_req_addr
   output [2*BYTES_W-1:0]   desc_rd_req_bytes
   input  [1:0]             desc_rd_rsp_valid
   output [1:0]             desc_rd_rsp_ready
   input  [2*128-1:0]       desc_rd_rsp_data
   input  [1:0]             desc_rd_rsp_last
   input  [2*2-1:0]         desc_rd_rsp_err
   // record writes
   output                   rec_wr_req_valid
   input                    rec_wr_req_ready
   output [ADDR_W-1:0]      rec_wr_req_addr
   output [4:0]             rec_wr_req_beats
   output                   rec_wr_dat_valid
   input                    rec_wr_dat_ready
   output [127:0]           rec_wr_dat_data
   output [15:0]            rec_wr_dat_strb
   output                   rec_wr_dat_last
   input                    rec_wr_rsp_valid
   input  [1:0]             rec_wr_rsp_err
   // accepted jobs to the scheduler and the UCI encoder
   output                   job_valid
   input                    job_ready
   output [JOB_W-1:0]       job_data
   input                    uci_ready                 // job_ready of tmg_uci_enc
   // results from the scheduler
   input                    res_valid
   output                   res_ready
   input  [RESULT_W-1:0]    res_data
   // abort state per ring, held until drained
   output                   abort_hp, abort_np
   // outcome cache errors and injection, to and from tmg_err
   output                   cache_ecc_valid
   output                   cache_ecc_uncorrectable
   output [OCC_W-1:0]       cache_ecc_entry
   output [8:0]             cache_ecc_syndrome
   output                   internal_err_pulse        // follower recheck mismatch
   input                    cache_inject_arm
   input                    inject_double
   input  [7:0]             inject_bit0, inject_bit1
   output                   cache_inject_taken_pulse

The top splits the job stream by ``J_TYPE``, so a UCI job is taken by the encoder and every
other job by the scheduler. A normal-ring job waits in a one-entry slot before the job
register, and the checks take no normal-ring descriptor while the slot or either check stage
holds one, so a normal-ring job never stalls the high-priority descriptors behind it. A UCI job
leaves the slot only while ``uci_ready`` is high and no other UCI job is on the job stream.
Meanwhile the admission sends high-priority jobs, and a UCI job is never offered to a busy
encoder. The encoder's ready does not depend on ``job_valid``, so no combinational loop is
formed. The completion writer keeps its own copy of ``cq_base``, loaded while
``cq_setup_pulse`` is high. The register file raises the pulse in the first cycle that shows
the new base and accepts a set-up only while no record is pending, so every record after a
set-up goes to the new ring.

The occasion scan, the group table and the outcome cache are parts of the command processor
(``tmg_cmd_scan``, ``tmg_cmd_admit``, ``tmg_cmd_cache``). Descriptor client 0 also carries the
scan's 32-byte reads (words 0 to 7). A leader job carries the union of RNTIs in ``J_RNTI`` and
``J_RNTI_CNT``, and a follower is sent to the scheduler only when it is decoded on its own.
High-priority jobs carry ``J_OUT_ADDR`` = 0. A follower recheck mismatch pulses
``internal_err_pulse`` together with an uncorrectable cache event. ``J_BP_LIST`` carries the
descriptor's ``BP_LIST`` as written, also when ``BP_EN`` is 0, and the scheduler ignores it
then. ``Q_BP_EXTRA`` of a result goes to record word 2 and, for a leader, into its cache word,
so a follower's record copies it. ``J_QUANT`` carries the descriptor's ``QUANT`` for DCI and
PBCH jobs and is 0 for UCI jobs. ``Q_Q_SHIFT`` of a result goes to record word 2 and into a
leader's cache word in the same way, and a record without a result (aborted, rejected or a
failed descriptor read) has ``Q_SHIFT`` 0.

The cache RAM is not reset, so every cache word has a stored flag, which is reset. A leader
sets the flag of its word at its retirement when it has a decode outcome, and clears it
without writing the RAM when it has none. All flags are cleared when the start descriptor of
an occasion retires, because every follower of an older occasion has completed by then. A
follower whose leader's flag is clear is sent as a job of its own without a cache read, so a
word from before reset or from an older occasion is never read. Both CRC calculators of the
cache start from zero and take the 24 leading ones as data, after up to seven zeros that fill
the first beat. Every beat is then a whole byte, and a parity or recheck pass of a payload of
A bits takes 3 + ceil(A/8) beats. A cache word uses 210 of its 247 data bits, with the outcome
flags and fields in bits 39:0, the scrambled parity in bits 63:40, the payload in bits 203:64,
``BP_EXTRA`` in bits 205:204 and ``Q_SHIFT`` in bits 209:206, and the unused data bits are
written as 0.

The sizes of the command processor are parameters, given in the following table. The
defaults are the shipped sizes, and a reduced build for the formal proofs sets smaller ones.
Ring sizes are registers and need no parameter. Any other combination stops the build.

=================  ============  ==============================================================
Parameter          Default       Meaning and allowed values
=================  ============  ==============================================================
``HAS_UCI``        1             UCI jobs leave on the job stream (0: they complete
                                 ``UNSUPPORTED``)
``HP_ROB_DEPTH``   16            High-priority reorder buffer entries, a power of two from 2
                                 to 16
``NP_ROB_DEPTH``   4             Normal reorder buffer entries, a power of two from 2 to 16
``OCC_ENTRIES``    48            Largest ``OCC_CNT`` and rows of the group table, 2 to 48. A
                                 smaller value also lowers the limit of check 8 (``ERR_OCC``)
``CACHE_ENTRIES``  48            Outcome cache words, ``OCC_ENTRIES`` to 64. Up to 16 words
                                 the RAM wrapper builds the cache from registers
``SCAN_READS``     4             Scan reads in flight, 1 to 7
=================  ============  ==============================================================

4. tmg_dma
==========

The DMA engine's client ports are given in the following listing. Read clients are indexed
by ``RD_CLIENT_*`` (0 highest priority), write clients by ``WR_CLIENT_*``. The AXI master
ports are those of ``tmg_top``.

.. code-block:: verilog

   input  [RD_CLIENTS-1:0]          rd_req_valid
   output [RD_CLIENTS-1:0]          rd_req_ready
   input  [RD_CLIENTS*ADDR_W-1:0]   rd_req_addr
   input  [RD_CLIENTS*BYTES_W-1:0]  rd_req_bytes
   output [RD_CLIENTS-1:0]          rd_rsp_valid
   input  [RD_CLIENTS-1:0]          rd_rsp_ready
   output [RD_CLIENTS*128-1:0]      rd_rsp_data
   output [RD_CLIENTS-1:0]          rd_rsp_last
   output [RD_CLIENTS*2-1:0]        rd_rsp_err
   input  [WR_CLIENTS-1:0]          wr_req_valid
   output [WR_CLIENTS-1:0]          wr_req_ready
   input  [WR_CLIENTS*ADDR_W-1:0]   wr_req_addr
   input  [WR_CLIENTS*10-1:0]       wr_req_beats      // 1 to 1023
   input  [WR_CLIENTS-1:0]          wr_dat_valid
   output [WR_CLIENTS-1:0]          wr_dat_ready
   input  [WR_CLIENTS*128-1:0]      wr_dat_data
   input  [WR_CLIENTS*16-1:0]       wr_dat_strb
   input  [WR_CLIENTS-1:0]          wr_dat_last
   output [WR_CLIENTS-1:0]          wr_rsp_valid
   output [WR_CLIENTS*2-1:0]        wr_rsp_err
   output                           idle              // no burst in flight
   input  [3:0]                     rd_stop           // descriptor clients 0 and 2
   output [4*2-1:0]                 rd_withdrawn      // 0 to 2 per read client

Only the two descriptor clients (0 and 2) take ``rd_stop``, and the bits of clients 1 and 3
are ignored. A descriptor client holds at most two requests that are not yet offered on AR,
one in its holding register and one in its burst splitter before the first burst is
granted. While ``rd_stop`` of a client is high, the client takes no request
(``rd_req_ready`` low), starts no burst and withdraws both. The count of withdrawn requests
is given on ``rd_withdrawn`` in the next cycle and is 0 in every other cycle. A request
whose first burst was granted before the stop is not withdrawn. Its later bursts wait while
the stop is high, and its response is returned as usual. Responses come back in the order
in which the requests were taken.

5. tmg_bsched
=============

The scheduler's ports are given in the following listing.

.. code-block:: verilog

   input                    job_valid
   output                   job_ready
   input  [JOB_W-1:0]       job_data
   output                   res_valid
   input                    res_ready
   output [RESULT_W-1:0]    res_data
   input                    abort_hp, abort_np
   // rate recovery
   output                   rr_start_valid
   input                    rr_start_ready
   output [SLOT_W-1:0]      rr_start_slot
   output [ADDR_W-1:0]      rr_start_in_addr
   output                   rr_start_link
   output [ADDR_W-1:0]      rr_start_link_addr
   output [E_W-1:0]         rr_start_e
   output [LOG2N_W-1:0]     rr_start_log2n
   output [K_W-1:0]         rr_start_k
   output                   rr_start_quant     // descriptor QUANT of a DCI or PBCH job
   input                    rr_done_valid
   output                   rr_done_ready
   input  [SLOT_W-1:0]      rr_done_slot
   input  [1:0]             rr_done_err        // AXI response code
   input                    rr_done_all_zero   // empty slot, completes as not found
   input  [Q_SHIFT_W-1:0]   rr_done_q_shift    // shift s, 0 in mode 0
   // code construction
   output                   cc_req_valid
   input                    cc_req_ready
   output [1:0]             cc_req_target      // CC_TARGET_SCL (SCL0), _BP, _SCL1
   output [3:0]             cc_req_type
   output [LOG2N_W-1:0]     cc_req_log2n
   output [K_W-1:0]         cc_req_k
   output [E_W-1:0]         cc_req_e
   input                    cc_done_pulse
   // SCL engines: lane e of each bus is engine e (0 SCL0, 1 SCL1)
   input  [1:0]             scl_enable         // SCL_EN
   input  [1:0]             scl_next_free
   output [1:0]             scl_next_discard_pulse  // drop the next table set
   output [1:0]             scl_job_valid
   input  [1:0]             scl_job_ready
   output [2*SLOT_W-1:0]    scl_job_slot
   output [2*LIST_LOG2_W-1:0] scl_job_list_log2
   output [2*LOG2N_W-1:0]   scl_job_log2n
   output [2*K_W-1:0]       scl_job_k
   output [2*4-1:0]         scl_job_type
   output [2*3-1:0]         scl_job_rnti_cnt
   output [2*4*RNTI_W-1:0]  scl_job_rnti
   input  [1:0]             scl_res_valid
   output [1:0]             scl_res_ready
   input  [2*8-1:0]         scl_res_status     // ST_OK, ST_NOT_FOUND, ST_ERR_ECC, ST_ABORTED
   input  [1:0]             scl_res_found
   input  [2*2-1:0]         scl_res_rnti_idx
   input  [2*PM_W-1:0]      scl_res_metric
   input  [2*PAYLOAD_W-1:0] scl_res_payload
   output [1:0]             scl_abort_pulse
   input  [19:0]            wdog_scl           // shared limit, one counter per engine
   output [1:0]             scl_wdog_pulse

Two internal wires of the scheduler serve the top-level cover points. ``scl_commit_pulse``
[1:0] is high for one cycle in the lane of the engine that takes an SCL commit, and
``scl_commit_kind`` [1:0], valid with it, is 0 when only one engine could take the job, 1 when
an idle engine was chosen over a busy one, 2 when the engine whose job started earlier was
chosen and 3 when a tie went to SCL0.

Every job keeps its ``QUANT`` (``J_QUANT_LSB``), which goes to rate recovery as
``rr_start_quant`` with each start, and the shift of its last done. A retry from memory runs
rate recovery again, and its done replaces the shift. A result with status ``OK`` or
``NOT_FOUND``, an empty slot's included, carries the shift at ``Q_Q_SHIFT_LSB``, and every
other result (``ABORTED`` and the errors) carries 0.

6. tmg_ratercv
==============

The rate-recovery unit's ports are given in the following listing.

.. code-block:: verilog

   // start and done: the rr_* signals of tmg_bsched, directions reversed
   input  [QUANT_M_W-1:0]   quant_m            // QUANT_M, sampled with each start
   // LLR read client (RD_CLIENT_LLR)
   output                   llr_rd_req_valid
   input                    llr_rd_req_ready
   output [ADDR_W-1:0]      llr_rd_req_addr
   output [BYTES_W-1:0]     llr_rd_req_bytes
   input                    llr_rd_rsp_valid
   output                   llr_rd_rsp_ready
   input  [127:0]           llr_rd_rsp_data
   input                    llr_rd_rsp_last
   input  [1:0]             llr_rd_rsp_err
   // store rows
   output                   st_wr_valid
   input                    st_wr_ready
   output [SLOT_W-1:0]      st_wr_slot
   output [ROW_W-1:0]       st_wr_row
   output [ROW_DATA_W-1:0]  st_wr_data

``rr_done_all_zero`` is set when fewer than K LLRs of the slot are nonzero at the positions that
are neither punctured nor shortened, counted on the final 6-bit values as the drain writes the
rows (after the saturating repetition and linked sums and the gain of the adaptive mode), so an
all-zero slot is included. ``rr_done_q_shift`` is the shift s of a job started with
``rr_start_quant`` 1, valid with ``rr_done_valid`` (also after a read error, when it is 0), and
0 for a job started with ``rr_start_quant`` 0. The scheduler carries it into the result bus
(``Q_Q_SHIFT_LSB``) of a job whose status is ``OK`` or ``NOT_FOUND``, and 0 otherwise.

The unit takes one beat a cycle through four stages: byte saturation, rotation onto the 16
banks, the read of the accumulator row in every bank, and the saturating add into a 10-bit
accumulator register per position. A bank that is written by one beat and added to at the
same row by the next (the linked buffer's first beat after the primary's last) takes the
written sum from the add stage, because its read came a cycle too early to see it. Beside the
rotation, the magnitudes of the enabled lanes are summed in groups of four, then per beat,
and added into S, which settles in the same cycle as the accumulator. The product P M is
registered a cycle after the job's set-up. The six comparisons of 4S with P M 2^1 to P M 2^6
are registered in the cycle after S settles, and the shift, the count of those that hold
less two, in the cycle after that. The drain reads its first accumulator row five cycles
after its start, so the shift is settled before it is needed and its choice costs no cycle.
The drain applies the gain and the fill in a stage of its own, between the accumulator read
and the lane crossbar. That stage adds one cycle to every job in both modes, and the drain
still writes one row a cycle (two for some rows of N up to 256). The unit test
``test_quant_latency`` of the ``ratercv`` run measures 11 cycles from the last beat to the
first store row for N = 256 and 512, and 12 for N = 32 and 128, the same in both modes.

7. tmg_llr_store
================

The store's ports are given in the following listing. Loader 0 is SCL0, loader 1 the BP
engine and loader 2 SCL1 (``LOADER_*``). The drain and the three loaders are served round
robin, one row a cycle.

.. code-block:: verilog

   // write port: the st_wr_* signals of tmg_ratercv, directions reversed
   input  [LOADERS-1:0]     ld_req_valid
   output [LOADERS-1:0]     ld_req_ready
   input  [LOADERS*SLOT_W-1:0] ld_req_slot
   input  [LOADERS*ROW_W-1:0] ld_req_row
   output [LOADERS-1:0]     ld_rsp_valid      // STORE_RD_LATENCY after acceptance
   output [LOADERS*ROW_DATA_W-1:0] ld_rsp_data
   output [LOADERS-1:0]     ld_rsp_corrected
   output [LOADERS-1:0]     ld_rsp_uncorrectable
   output                   ecc_event_valid
   output [1:0]             ecc_event_loader  // LOADER_* of the row read
   output                   ecc_event_uncorrectable
   output [STORE_ADDR_W-1:0] ecc_event_addr
   output [ROW_CHECK_W-1:0] ecc_event_syndrome
   input                    inject_arm
   input                    inject_double
   input  [7:0]             inject_bit0
   input  [7:0]             inject_bit1
   output                   inject_taken_pulse

The drain is port 0 and loader l is port l + 1. The ports after the one served last go
first, in increasing order, so a waiting request is taken within three cycles, after at
most one row of each other port. ``ecc_event_loader`` names the loader whose response
carries the error, and the top maps it to the ``ENG_*`` code of ``tmg_err``
(``LOADER_SCL`` to ``ENG_SCL``, ``LOADER_BP`` to ``ENG_BP``, ``LOADER_SCL1`` to
``ENG_SCL1``).

8. tmg_codecon
==============

The code-construction unit's ports are given in the following listing.

.. code-block:: verilog

   // request: the cc_* signals of tmg_bsched, directions reversed
   output                   tbl_valid
   output [1:0]             tbl_target       // CC_TARGET_*: SCL0, BP, UCI, SCL1
   output [TBL_SEL_W-1:0]   tbl_sel          // TBL_FROZEN, TBL_INFO, TBL_CONST
   output [TBL_ADDR_W-1:0]  tbl_addr
   output [TBL_DATA_W-1:0]  tbl_data
   output                   cc_done_pulse

A table write carries ``TBL_LANES`` (4) lanes of ``TBL_ENTRY_W`` (33) bits, and ``tbl_addr``
is the group g. A ``TBL_FROZEN`` write holds frozen rows 4g to 4g + 3 in bits 15:0 of lanes
0 to 3, a ``TBL_INFO`` write holds info entries 4g to 4g + 3 in lanes 0 to 3, and a
``TBL_CONST`` write holds the constant in bits 23:0 of lane 0. A UCI build (target UCI, N up
to 1,024) writes the frozen rows and one ``TBL_PC`` write at group 0, whose lanes 0 to 2 hold
the PC positions in increasing order in bits 9:0 with bit 32 set (all lanes 0 when n_PC is 0),
and no info entries or constant.

One table set is built at a time. The scheduler requests builds for ``CC_TARGET_SCL``,
``CC_TARGET_BP`` and ``CC_TARGET_SCL1``, and every write of a build carries the target of
its request, so the top routes it to that engine. UCI builds carry ``CC_TARGET_UCI``.

Build order
-----------

When the port is free, the next build is chosen from the waiting requests. The scheduler
offers its best waiting request on ``cc_req_*``, which is an SCL build before a BP build and,
of two SCL builds, the one that has waited longer (the older job on a tie). The unit takes
the offered build before a waiting UCI request unless the UCI request is aged against it, as
given in the following table. The port takes the next request in the cycle of the done pulse,
so it never idles while a request waits.

================= ==================================================
Offered build     The UCI request goes first after
================= ==================================================
SCL build         four SCL builds taken while it waits
BP build          two BP builds taken while it waits
none              no build
================= ==================================================

The SCL and BP builds are counted apart from the cycle ``uci_cc_req_valid`` rises, and both
counts clear when the UCI request is taken. The UCI request is aged against the offered build
when the count of that kind has reached its limit in the table. A UCI request aged by SCL
builds alone still goes after a BP build, and one aged by BP builds alone still goes after an
SCL build. A BP request that has not been taken is replaced by an SCL request, so the payload
can change while ``cc_req_valid`` is high and ``cc_req_ready`` low, but only from BP to SCL.
``uci_cc_req_ready`` is high when the port is free and either no build is offered or the UCI
request is aged against the offered build. ``cc_req_ready`` is low while a UCI request that
is aged against the offered build waits.

Build waits
-----------

The waits in the following table are counted to the cycle a request is taken, from the cycle
after its job is committed for SCL and from the cycle ``uci_cc_req_valid`` rises for UCI. A
decode build takes at most T = 100 cycles (``make test SELECT="codecon_budget"``) and a UCI
build at most U = 120 cycles (N = 1,024, ``UCI_BUILD_LIMIT`` of the unit's checker), each
from the cycle it is taken to its done pulse. D is the shortest time between two SCL build
requests of one engine. The tables of a request are complete at most T, or U for UCI, after
it is taken.

====================== ======================================= ================================
Request                Builds waited, at most                  Cycles, at most
====================== ======================================= ================================
SCL, D >= 740          2                                       U + T = 220
SCL, D < 740           3                                       2U + T = 340
UCI, D >= 740          5                                       U + 4T = 520
UCI, every D           7                                       U + 6T = 720
====================== ======================================= ================================

A UCI request waits for the build in progress and for at most two BP builds and four SCL
builds, because the unit then takes it ahead of the offered build.

Each engine has one next-job buffer and raises its next request only when the job in that
buffer starts, which is after its build. A request appears on ``cc_req_*`` one cycle after
its engine raises it, and a build taken in that cycle counts as the build in progress. While
the SCL aging does not take effect, an SCL request waits for the build in progress and for
the other engine's SCL build if that request was raised first, and no third SCL request can
pass. An SCL request taken during a UCI wait was then raised at most U + T before the UCI
request. Until an engine has a second SCL build taken in that wait, the wait is at most
U + 4T (the build in progress, two BP builds and one SCL build of each engine), so two
requests of one engine taken in it are less than 2U + 5T = 740 cycles apart. For D of at
least 740 each engine therefore has at most one SCL build taken, the count of SCL builds
stays at two or below and the aging never takes effect. D is at least one build and the
start of the job, and at least the shortest SCL job on the engine. SCL jobs of N = 512 take
about 1,000 cycles, so for them D is above 740.

Short SCL jobs can bring D below 740, and so can an abort, because a committed job that is
cancelled frees its buffer once its build is done, without running. Below 2T two engines can
keep an SCL request waiting at every free port cycle, and a UCI request is then taken after
its fourth SCL build. Only when SCL requests come less than 740 cycles apart can the SCL
aging take effect, and an SCL request can then also wait for one UCI build.

9. tmg_scl
==========

The SCL engine's ports are given in the following listing.

.. code-block:: verilog

   input                    tbl_valid        // written only when tbl_target is SCL
   input  [TBL_SEL_W-1:0]   tbl_sel
   input  [TBL_ADDR_W-1:0]  tbl_addr
   input  [TBL_DATA_W-1:0]  tbl_data
   output                   next_free        // the next table set may be written
   input                    next_discard_pulse  // drop the next table set
   // job: the scl_job_* signals of tmg_bsched as job_*, directions reversed
   // store loader 0: ld_req_valid, ld_req_ready, ld_req_slot, ld_req_row,
   // ld_rsp_valid, ld_rsp_data, ld_rsp_corrected, ld_rsp_uncorrectable (one lane)
   // result: the scl_res_* signals of tmg_bsched as res_*, directions reversed
   input                    abort_pulse
   output                   internal_err_pulse
   output                   busy

The engine ignores the lanes of rows at or past N/16 and of info entries at or past K,
whatever they hold, and the order of the table writes is free.

``next_free`` is driven by a register. It falls in the cycle after the first table write
of a set and rises in the cycle after the job accept or the ``next_discard_pulse`` that
frees the set. It is low in reset and in the first cycle after reset, so no input of the
engine reaches it through logic.

``ld_req_valid`` and ``ld_req_row`` are driven by registers as well. The valid is high while
a request is held, and otherwise in the load state after its first cycle while rows are left
and no row was uncorrectable. Its register is loaded a cycle ahead with that rule.

The engine's sizes follow two macros of the shared definitions, so one RTL builds both the
shipped engine and the reduced engine that the layout takes. The macros are given in the
following table.

=====================  =======  =======  ========  ==========================================
Macro                  Shipped  Layout   Accepted  Sizes that follow it
=====================  =======  =======  ========  ==========================================
``TMG_LIST_MAX``       8        2        2, 8      Paths (PE lanes, leaf units, list slots,
                                                   partial sums, decided bits, CRC states),
                                                   path index width, sorter lanes (two per
                                                   path)
``TMG_LOG2N_MAX_DEC``  9        7        7 to 9    Channel array (N/16 rows), path LLR blocks
                                                   (stages 1 to log2 N - 1), partial-sum
                                                   stages, frozen set
=====================  =======  =======  ========  ==========================================

A value outside the accepted range stops elaboration in lint, the synthesis elaboration check
and the simulator, because the engine then instantiates a module that does not exist
(``tmg_unsupported_scl_list_max`` or ``tmg_unsupported_scl_log2n_max_dec``). The list-size
input of the sorter names lists up to 2^(2^w - 1) with w bits, which matches its outputs only
at 2 and 8 paths. The table rows and the channel array need N of at least two windows of 64
LLRs, and a store slot holds N up to 512. A reduced engine decodes list sizes up to
``TMG_LIST_MAX`` and N up to 2^``TMG_LOG2N_MAX_DEC``, and a job beyond either must not be
offered to it. Its ports keep the shipped widths. The unit run
``scl_reduced`` runs the unit testbench on the layout's sizes.

10. tmg_sorter
==============

The sorter's ports are given in the following listing.

.. code-block:: verilog

   input                       in_valid
   input  [SORT_IN*PM_W-1:0]   in_metric
   input  [SORT_IN-1:0]        in_mask
   input  [LIST_LOG2_W-1:0]    in_list_log2
   output                      out_valid        // SORT_LATENCY cycles after in_valid
   output [SORT_OUT*SORT_IDX_W-1:0] out_index
   output [SORT_OUT*PM_W-1:0]  out_metric
   output [SORT_OUT-1:0]       out_mask

11. tmg_bp
==========

The BP engine's ports are given in the following listing. It has the table port,
``next_free`` and ``next_discard_pulse`` of ``tmg_scl`` (written when ``tbl_target`` is BP),
store loader 1 with the signals of loader 0, and the settings below, which it samples when it
accepts a job.

.. code-block:: verilog

   input                    job_valid
   output                   job_ready
   input  [SLOT_W-1:0]      job_slot
   input  [LOG2N_W-1:0]     job_log2n
   input  [K_W-1:0]         job_k
   input  [E_W-1:0]         job_e            // rate-matched length
   input  [3:0]             job_type
   input  [2:0]             job_rnti_cnt
   input  [4*RNTI_W-1:0]    job_rnti
   input  [1:0]             job_term
   input  [BP_ITER_W-1:0]   job_iter_cap
   input  [BP_SCALE_W-1:0]  job_scale
   input  [BP_LIST_W-1:0]   job_list         // BP_LIST, extra attempts allowed
   input  [BP_LIST_W-1:0]   job_attempt      // first attempt to run, 0 or a retry's
   input  [1:0]             cfg_shift        // BP_SHIFT
   input  [5:0]             cfg_stable       // BP_STABLE
   input  [5:0]             cfg_osc          // BP_OSC
   input  [5:0]             cfg_noprog       // BP_NOPROG
   input  [19:0]            cfg_wdog         // WDOG_BP
   input  [BP_AMP_W-1:0]    cfg_amp          // BP_AMP
   input  [BP_SEED_W-1:0]   cfg_seed         // BP_SEED
   input  [BP_FLIPS_W-1:0]  cfg_gate_flips   // BP_GATE.FLIPS
   input                    cfg_gate_conv    // BP_GATE.CONV
   input                    cfg_gate_osc     // BP_GATE.OSC
   output                   res_valid
   input                    res_ready
   output [7:0]             res_status       // ST_OK resolved, ST_NOT_FOUND miss,
                                             // ST_ERR_ECC uncorrectable load, ST_ABORTED
   output                   res_found
   output [1:0]             res_rnti_idx
   output [BP_ITER_W-1:0]   res_iters
   output [BP_CLASS_W-1:0]  res_class
   output [PAYLOAD_W-1:0]   res_payload
   output [BP_LIST_W-1:0]   res_extra        // last attempt run; with ST_ERR_ECC the
                                             // attempt whose reload failed
   input                    abort_pulse
   output                   internal_err_pulse
   output                   wdog_pulse
   output                   busy
   // iteration trace for the testbench, one beat per checked iteration
   output                   trace_valid
   output [BP_ITER_W-1:0]   trace_iter
   output [NMAX_DEC-1:0]    trace_u
   output [NMAX_DEC-1:0]    trace_x
   output [9:0]             trace_flips
   output                   trace_g_pass
   output [3:0]             trace_crc_pass   // one bit per RNTI (bit 0 for PBCH)
   output [BP_LIST_W-1:0]   trace_attempt    // attempt of the beat

The engine returns one result per accepted job, an aborted one included. ``trace_*`` gives
exactly one beat for each iteration of every attempt, in order, before the result, with
``trace_iter`` counting from 1 in each attempt, so the beats of the last attempt run from 1
to the reported ``res_iters``. Top-level builds leave the trace open. A miss
(``ST_NOT_FOUND``) carries the class and iteration count that the job's record will report
when SCL decodes it. ``ST_ERR_ECC`` means an uncorrectable row was loaded; the scheduler
retries the job from memory.

The engine is built from ``tmg_bp_core`` (message banks, processing elements and schedule)
and its control. The core's ports are given in the following listing.

.. code-block:: verilog

   input                    start_pulse      // messages cleared, iteration 1 begins
   input                    stop_pulse       // abandon; idle within 4 cycles
   input  [LOG2N_W-1:0]     log2n
   input  [BP_SCALE_W-1:0]  scale
   input  [NMAX_DEC-1:0]    frozen           // held for the whole job
   input                    ch_wr_valid      // shifted channel LLRs, before start_pulse
   input  [ROW_W-1:0]       ch_wr_row
   input  [ROW_LLRS*CH_LLR_W-1:0] ch_wr_data
   output                   iter_valid       // end of each iteration, one cycle
   output [NMAX_DEC-1:0]    iter_u           // u_t, frozen positions 0
   output [NMAX_DEC-1:0]    iter_x           // x_t
   output                   busy

After ``start_pulse`` the core runs iterations back to back until ``stop_pulse``. Bits at or
past N of ``frozen``, ``iter_u`` and ``iter_x`` are don't-care. ``log2n`` and ``scale`` are
sampled with ``start_pulse``, and ``frozen`` and the channel rows do not change while ``busy``
is high. The first ``iter_valid`` comes 2n (ceil(N/256) + 3) cycles after the edge that takes
``start_pulse``, and the next ones follow at the same spacing. ``iter_u`` and ``iter_x`` are
valid in the ``iter_valid`` cycle only, so the control captures them there. ``busy`` falls in
the cycle after ``stop_pulse``.

The control's checker gives the decision of iteration t max(1, N/32) + 6 cycles after its
``iter_valid``, so it needs iterations at least max(1, N/32) + 8 cycles apart, which its bound
checker holds. The watchdog counts while the engine loads and iterates, and a decision in the
cycle of the expiry wins. An abort returns ``ST_ABORTED`` with class not run and ``res_iters``
equal to the trace beats already given, also when an outcome was waiting to be returned. An
uncorrectable row and an all-zero input report 0 iterations. ``trace_u`` and ``trace_x`` are 0 at
and past N, and ``trace_u`` is 0 at frozen positions. ``trace_crc_pass`` is the CRC test of the
iteration's word before the rule that counts a pass only with a G-matrix pass or no flip, so a
beat can show a pass in an iteration that goes on. It is 0 for an all-zero PBCH word, which the
CRC test fails.

11.1 List mode
--------------

A job with ``job_list`` above 0 can take up to that many extra attempts after its first
pass (attempt 0). Each attempt is an ordinary pass with the job's iteration cap, scaling,
termination mode and qualifying rule. Its first iteration has no previous word, so it never
counts as unchanged. After a miss of attempt a, attempt a + 1 starts when a is below
``job_list`` and the gate in the following table allows it. The smallest flip count is the
one that the no-progress rule tracks in attempt a, the first iteration's count of K included.
A final-check mismatch counts as a converged miss.

==============  ==========================================================
Class of a      Another attempt when
==============  ==========================================================
Converged       ``BP_GATE.CONV`` is 1
Oscillation     ``BP_GATE.OSC`` is 1
Unconverged     the smallest flip count of the attempt is at most ``FLIPS``
Other           never (resolved, not run, watchdog)
==============  ==========================================================

An extra attempt stops the core, reloads the slot through loader 1 (N/16 rows, SECDED
checked, in the store's round robin) and starts the core again, which clears every message.
Each LLR y at codeword position i (store row r, lane l, i = 16 r + l) becomes
sat(y + d(a, i)) to plus or minus 31 before the input shift. The perturbation d is given below
for the seed S, with all sums modulo 2^16 and rotl the left rotation of a 16-bit word.

.. code-block:: text

   v0 = {5'b0, a[1:0], i[8:0]} ^ S
   v1 = (v0 + rotl(v0, 5)) ^ 16'h9E37
   v2 = (v1 + rotl(v1, 9)) ^ 16'h79B9
   v3 = (v2 + rotl(v2, 3)) ^ 16'h7F4A
   t  = (v3[3:0] ^ v3[11:8]) + (v3[7:4] ^ v3[15:12]) - 15
   d  = sign(t) ((|t| BP_AMP + 8) >> 4)

Punctured and shortened positions keep their stored values. With B = N/32, position i lies
in sub-block b = i / B at offset i mod B, and its circular-buffer index is j = p B + i mod B,
where P(p) = b in the sub-block interleaver pattern of the standard. For E at least N no
position is fixed. Otherwise, when 16 K is at most 7 E, the positions with j below N - E are
punctured, and else those with j at or above E are shortened. K is ``job_k``, and the engine
derives the mask itself, 16 positions a cycle.

The perturbation takes five pipeline stages on the load path (three hash rounds, the scaled
triangular value and the saturating add), and attempt 0 passes through the same stages
unchanged, so every load takes five cycles more than the rows alone. With no store stall an
extra attempt's core starts N/16 + 13 cycles after the last trace beat of the attempt before
it (``bp_list`` run, ``test_reload_time``). The iteration time of each attempt is unchanged.

The watchdog counter restarts at each attempt's reload, and an expiry ends the job at once
with class watchdog. The all-zero input rule applies to attempt 0 only. An uncorrectable row
in the reload of attempt a returns ``ST_ERR_ECC`` with ``res_extra`` a and ``res_iters`` 0. A
job offered with ``job_attempt`` a starts with the perturbed load of attempt a, without the
all-zero rule when a is above 0. An abort in any attempt returns ``ST_ABORTED`` as it does
for a single pass. ``res_extra`` gives the last attempt started (the extra attempts run),
and ``res_iters`` and ``res_class`` describe that attempt. ``cfg_amp``, ``cfg_seed`` and the
gate settings are sampled at acceptance with the other settings.

11.2 Reduced build
------------------

A reduced build elaborates only with ``TMG_BP_PES`` from N/4 to N/2 of its largest decode N,
because the schedule takes one or two passes a stage. Other counts stop elaboration on a missing
module whose name gives the fault (``tmg_unsupported_bp_pes_below_n_over_4`` or
``tmg_unsupported_bp_pes_above_n_over_2``).

12. Scheduler changes for BP and watchdogs
==========================================

``tmg_bsched`` has a BP port set beside the SCL engines' lanes, and the SCL watchdogs
(``wdog_scl`` and ``scl_wdog_pulse`` are listed in section 5). The BP ports are given in the
following listing.

.. code-block:: verilog

   input                    bp_next_free
   output                   bp_next_discard_pulse
   output                   bp_job_valid
   input                    bp_job_ready
   output [SLOT_W-1:0]      bp_job_slot
   output [LOG2N_W-1:0]     bp_job_log2n
   output [K_W-1:0]         bp_job_k
   output [3:0]             bp_job_type
   output [2:0]             bp_job_rnti_cnt
   output [4*RNTI_W-1:0]    bp_job_rnti
   output [1:0]             bp_job_term
   output [BP_ITER_W-1:0]   bp_job_iter_cap
   output [BP_SCALE_W-1:0]  bp_job_scale
   output [E_W-1:0]         bp_job_e           // rate-matched length
   output [BP_LIST_W-1:0]   bp_job_list        // BP_LIST, extra attempts allowed
   output [BP_LIST_W-1:0]   bp_job_attempt     // first attempt to run
   input                    bp_res_valid
   output                   bp_res_ready
   input  [7:0]             bp_res_status
   input                    bp_res_found
   input  [1:0]             bp_res_rnti_idx
   input  [BP_ITER_W-1:0]   bp_res_iters
   input  [BP_CLASS_W-1:0]  bp_res_class
   input  [PAYLOAD_W-1:0]   bp_res_payload
   input  [BP_LIST_W-1:0]   bp_res_extra       // extra attempts run, or the failed attempt
   output                   bp_abort_pulse

The SCL watchdogs live in the scheduler, one counter per engine, and each compares its count
with ``wdog_scl`` as it stands in every cycle. With a job accepted by SCL engine e in cycle a
and a constant limit, a result offered by cycle a + ``WDOG_SCL`` + 1 is kept; otherwise lane e
of ``scl_abort_pulse`` and ``scl_wdog_pulse`` is high in cycle a + ``WDOG_SCL`` + 2, and the
result that follows counts as the expiry. A limit lowered to the count reached or below
gives the pulses in the cycle after the first cycle that holds the new limit. No expiry is taken while the job's ring is aborting. A BP store error is retried
from memory and goes back to BP; an SCL store error or expiry is retried and goes back to the
SCL queue, where either engine can take it, and BP is not run again.

Every job keeps its ``BP_LIST`` (``J_BP_LIST_LSB``) and the attempt at which BP starts, 0
when the job is read from memory the first time. A BP result of ``ST_ERR_ECC`` with
``bp_res_extra`` = a sets that attempt to a, so the retry from memory resumes at attempt a.
The record's ``BP_EXTRA`` (``Q_BP_EXTRA_LSB``) is set as the following table gives.

=============================================== ==============================================
Record                                          ``BP_EXTRA``
=============================================== ==============================================
Resolved by BP                                  ``bp_res_extra`` of that result
BP miss, then SCL (an SCL retry included)       ``bp_res_extra`` of the miss
Job without BP                                  0
BP pass ended in a second store error           0
``ABORTED``                                     0
=============================================== ==============================================

13. tmg_uci_enc
===============

The UCI encoder takes UCI jobs of the job stream and returns results on the result stream.
Its ports are given in the following listing.

.. code-block:: verilog

   input                    job_valid
   output                   job_ready
   input  [JOB_W-1:0]       job_data
   output                   res_valid
   input                    res_ready
   output [RESULT_W-1:0]    res_data
   input                    abort_np
   input  [19:0]            wdog_limit       // WDOG_UCI
   output                   wdog_pulse
   // payload read client (RD_CLIENT_PAYLOAD), as llr_rd_* of tmg_ratercv
   // output write client (WR_CLIENT_UCI): req (addr, beats), dat (data, strb, last), rsp
   // code construction, second requester: uci_cc_req_valid, uci_cc_req_ready,
   // uci_cc_req_log2n, uci_cc_req_k (K_r + n_PC), uci_cc_req_e (E_r), uci_cc_req_npc,
   // and the table port with tbl_target UCI
   output                   busy

14. tmg_err
===========

The error unit's ports are given in the following listing.

.. code-block:: verilog

   input                    store_ecc_valid
   input                    store_ecc_uncorrectable
   input  [STORE_ADDR_W-1:0] store_ecc_addr
   input  [8:0]             store_ecc_syndrome
   input  [1:0]             store_ecc_engine     // ENG_* code of the loading engine
   input                    cache_ecc_valid
   input                    cache_ecc_uncorrectable
   input  [OCC_W-1:0]       cache_ecc_entry
   input  [8:0]             cache_ecc_syndrome
   input  [ERR_SRCS-1:0]    internal_err_pulse   // SCL0, BP, follower recheck, SCL1 (bit 0 first)
   input  [ERR_SRCS-1:0]    wdog_pulse           // SCL0, BP, UCI, SCL1
   input                    clear_corr_pulse     // register writes
   input                    clear_uncorr_pulse
   input                    clear_first_pulse
   input                    clear_internal_pulse
   input                    clear_wdog_pulse
   input  [31:0]            ecc_inject           // ECC_INJECT register
   output                   inject_clear_pulse   // once mode: ARM back to 0
   output                   store_inject_arm     // to tmg_llr_store
   output                   cache_inject_arm     // to tmg_cmd
   output                   inject_double
   output [7:0]             inject_bit0
   output [7:0]             inject_bit1
   input                    store_inject_taken_pulse
   input                    cache_inject_taken_pulse
   output [31:0]            ecc_corr_count
   output [31:0]            ecc_uncorr_count
   output [31:0]            ecc_first
   output [31:0]            internal_err_count
   output [31:0]            wdog_count
   output [IRQ_W-1:0]       event_pulse          // ECC_CORR, ECC_UNCORR, WATCHDOG, INTERNAL

A memory with ``*_inject_arm`` high flips code-word bit ``inject_bit0`` (and ``inject_bit1``
when ``inject_double``) of its next write and pulses ``*_inject_taken_pulse`` for it.
``store_ecc_engine`` is 1 (BP), 2 (SCL0) or 3 (SCL1) with every store event and fills
``ECC_FIRST.ENGINE`` when that event is captured. Each bit of ``internal_err_pulse`` and
``wdog_pulse`` counts one, so pulses of both SCL engines in one cycle add two.

15. tmg_crc_track
=================

The distributed-CRC tracker of the SCL engine folds a leaf's information bits into every
path's parity accumulator (``fin_valid``) and checks the leaf's parity bits in the next
cycle, when ``kill_valid`` and ``kill_mask`` are valid. Its input rule is given in the
following table, and its bound checker holds it.

=========================  ============================================================
Rule                       Reason
=========================  ============================================================
No ``fin_valid`` in the    The check of a fold uses that cycle, and a second fold would
cycle after a fold         overwrite the entries under check
``start`` never with       The start loads every accumulator, and a fold in the same
``fin_valid``              cycle would be lost
``fin_count`` at most 32   Leaves are at most 32 bits
=========================  ============================================================

Each slot's alive mask is its dead mark. A PBCH job starts with one bit set, a failed
unscrambled parity bit clears the whole mask, and ``kill_mask`` flags every slot whose
mask is empty after the check, also one that was dead before it.
