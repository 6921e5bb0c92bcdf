.. ---------------------------------------------------------------------------
.. verification.rst : test plan and cover points
.. ---------------------------------------------------------------------------

===============================
Temagami-FEC verification plan
===============================

1. Approach
===========

One transaction-level Python model (``dv/model``) is written from the interface and
architecture specifications. It takes register writes and a memory image and predicts the
records of each ring in order, every memory write, and per job the decisions and the
surviving SCL paths after every sort. Reference code written from TS 38.212 encodes and
rate-matches, and it is checked against py3gpp 0.6.0 wherever py3gpp has the same step.
The testbench is cocotb 2.1 with pyuvm, cocotbext-apb, cocotbext-axi and cocotb-coverage.
Bound SystemVerilog checkers carry the handshake, FIFO and ordering rules in every
simulation. Every test has a cycle watchdog and runs on a fixed seed.

The coverage simulator keeps one stored value for a signal declared inside a generate loop
when that signal is the argument of ``$stable``, ``$past``, ``$rose``, ``$fell`` or
``$changed`` or the antecedent of ``|=>``, and every iteration then reads the value of
iteration 0. Part-selects of ports and module signals indexed by the loop variable, and
functions of them, are sampled per iteration, and so are the signals of a checker bound to
a module placed in a loop. Every use of these functions and of ``|=>`` inside a generate
loop of the checkers was audited. The command processor (descriptor request and response
holds of both rings), the channel LLR store (port order, loader request hold and response
timing) and rate recovery (bank writes of the unit and of its accumulator) sample only
indexed ports and module signals. The DMA checker compares each read client's withdrawal
count with a registered copy of that client's stop, and the scheduler's checker compares
the held offers and results of its lanes with registered copies, so no check samples a
signal of its loop. The descriptor fetch, scan, reorder buffer and admission checkers have
no generate loop. A new check inside a generate loop must sample indexed module signals or
compare with a registered copy of its own.

2. Test plan
============

The planned tests are listed in the following table, with the run that holds each. The
README states which of them pass in the current build.

====  ============================================  ======================  =========================
No.   Test                                          Run                     Checks
====  ============================================  ======================  =========================
T1    SECDED: every single and double error         ``common_*``            Correction and detection
T2    FIFO and RAM wrappers, random traffic         ``common_*``            Data, flags, checker
T3    Sorter: random, ties, saturated, invalid      ``sorter``              L smallest, order, ties
T4    CRC calculator and final check                ``crc``                 py3gpp's CRC
T5    DMA: unaligned, 4 KB, errors, backpressure,   ``dma``                 Data, bursts, priority,
      reset in mid-traffic                                                  outstanding reads
T6    Registers, field checks, records, abort,      ``front_*``             Interface sections 3 to 6
      full completion ring, descriptor errors
T7    Rate recovery over N, modes, boundary,        ``ratercv``             Model slot contents
      saturation, linked combining
T8    Store: arbitration, injected errors           ``llr_store``           Data, ECC flags
T9    Code construction over every DCI K and PBCH   ``codecon``             Model tables, ROM vs
                                                                            py3gpp
T10   Scheduler: order, priority bound, slot        ``bsched``              One result per job
      reuse, abort, read errors, all-zero, retry,
      ``Q_SHIFT`` of each ending
T11   SCL at L = 1, 2, 4, 8, N = 32 to 512, dead    ``scl``,                Survivors after each
      marks, a list ended by a kill or by a sort,   ``scl_short_reset``     sort, results, kills,
      a one-cycle reset at the end of a channel                             dead marks
      load
T12   SCL latency, N = 512, K = 164, L = 8          ``scl``                 Cycle count
T13   Top level: DCI and PBCH, noise-free and       ``top_*``               Records vs model and
      AWGN, L = 1                                                           py3gpp payloads
T14   Top level: field errors, SLVERR and DECERR,   ``top_*``               Records, drained state
      abort during a burst, full completion ring
T15   Top level: reset in mid-traffic, APB access   ``top_*``               Design review R7
      in the first cycle after reset
T16   Top level: random jobs with backpressure and  ``top_*``               Scoreboard
      random initial datapath state
T17   Formal: completion ordering, record tags and  ``make formal``         k-induction, depth 2,
      fields of every record kind, phase after      (``rob_order``)         reorder buffers 2 + 2, 4
      body, at the reorder buffers and the                                  + 2 and 16 + 4
      completion writer
T18   Formal: pointer memory no-alias rule          ``make formal``         k-induction, depth 8, 4
                                                    (``scl_ptr``)           paths, 3 stages
T19   BP engine: every iteration's decisions,       ``bp*``                 Model trace and result,
      classes, shifts, scales, watchdog, abort,                             iteration time, channel
      the qualifying test of a CRC pass (the first                          bank of each attempt
      iteration alone in ``bp_term``); list mode
      (``bp_list``): perturbed reloads at N = 32
      to 512 in each rate-matching mode, fixed
      positions, each gate decision, watchdog,
      store error and abort in a later attempt,
      ``BP_LIST`` 0
T20   Occasion scan, groups, outcome cache, review  ``front_cmd_occ``,      Spec 5.3 reference,
      cases R2, R6, R12 to R15, an occasion start   ``front_cmd_cov``       records
      fetched before a set-up that ended a scan
T21   UCI encoder over A, N, modes, errors, abort   ``uci``                 Model output image, cycle
                                                                            bound
T22   Error unit: counts, capture, injection        ``err``                 Cycle model
T23   Top level: BP, occasions, UCI, store upsets,  ``top_*``               Records vs model, cycle
      occasion target, latency, reset rule                                  targets
T24   Top level: SCL watchdog at acceptance and in  ``top_watchdog``        Records, ``WDOG_EXP``,
      mid-decode, one expiry then a decode, BP                              cause, reread LLRs
      watchdog in mid-pass, UCI watchdog, a
      63-iteration BP pass under the reset limit
T25   Top level: outcome cache upsets, corrected,   ``top_cache``           Records, ECC counts,
      uncorrectable, and a three-bit upset that                             ``ECC_FIRST``,
      the follower recheck catches                                          ``INTERNAL_ERR``, causes
T26   Top level: corner cases of the requirements   ``top_corners`` and     Records vs model, cycles
      (table below)                                 others
T27   Top level: occasion member with its own       ``top_occ_visible``     Records by the rule of
      ``OCC_START`` rejected with                                           interface section 5.3 and
      ``ERR_OCC_VISIBLE``, grouped by the scan                              by the model
T28   Top level: SCL latency, N = 512, K = 164, L   ``top_latency``         At most 1,200 cycles; BP
      = 8, BP off, from the last LLR row stored to                          on reported beside it
      the SCL decision
T29   Formal: sorter selection                      ``make formal``         k-induction, every
                                                    (``sorter_order``)      property at 4 lanes, the
                                                                            first stage at 16
T30   Formal: scheduler jobs and SCL watchdog       ``make formal``         k-induction, depth 16, 2
                                                    (``bsched_jobs``)       and 3 slots
T31   Top level: CI and CQ_PI read in the cycle     ``top_setup``           Read value 0, records
      after a set-up, cache flips that cancel
T32   Top level: persistent injection into the      ``top_persist``         Records, counts, capture
      store and the outcome cache
T33   Top level: UCI at the largest E with one and  ``top_uci_limits``      Output image vs model,
      two code blocks                                                       encode-time bound
T34   Reduced engines of the layout (BP 32          ``bp_reduced``,         Model trace and results
      elements, SCL L up to 2, N up to 128)         ``scl_reduced``
T35   False reports of noise-only DCI candidates    ``make far``            Reports seen within the
      (bit-exact model), mode 0 and the adaptive                            99 % Poisson bound of
      mode at c = 16                                                        the allowance, estimate
                                                                            within it; CRC tests per
                                                                            candidate
T36   Top level: SCL dead marks on noise and on     ``top_false``           Records vs model, SCL
      decoded DCIs, an alive path pushed out,                               time of an early end, BP
      every path killed at the first CRC bit,                               trace vs model, engine
      scrambled bits in three leaves at E = 108, a                          handshakes
      BP CRC pass that does not count, empty slots
      and an empty leader, demapper scales 2 to 8
T37   Top level, both SCL engines: busy at once,    ``top_scl2``,           Records vs model, ENGINE,
      an engine disabled in mid-traffic, a write    ``top_scl2_errors``     commits and starts per
      of 0 to ``SCL_EN``, watchdog and store upset                          engine, choice rule,
      on each engine, abort with both busy, PBCH                            ``WDOG_EXP``,
      beside DCI, occasions with followers                                  ``ECC_FIRST.ENGINE``
T38   Top level: random jobs, groups and            ``top_scl2_random``     Scoreboard, both ENGINE
      ``SCL_EN`` writes, with backpressure                                  codes seen
T39   Top level: carrier-aggregation occasion, two  ``top_occasion_ca``     At most 61,440 cycles;
      cells of 48 candidates, BP on for the first;  (``_s2``, ``_s3``,      slot occupancy reported
      with SCL1 off and BP on for both              ``_side``)
T40   Top level: SCL latency on each engine while   ``top_latency_ca``      At most 1,200 cycles;
      the other engine loads and BP and UCI builds  (``_short``)            contention reached in
      are pending (design review R24)                                       every trial
T41   Top level: UCI jobs beside a steady DCI load  ``top_uci_wait``        Records vs model, no
      with BP on and off that keeps both SCL                                ``WDOG_EXP``, build rank
      engines and BP busy, with N = 512 and with N                          at every take, UCI and
      = 64 SCL jobs, ``WDOG_UCI`` at reset and                              SCL waits within the
      just above the wait and encode bounds                                 code-construction bounds
      (design review R29)
T42   Top level: SCL commits beside an aged UCI     ``top_uci_wait_r30``    SCL build right after the
      request and a waiting BP request (design                              build in progress and the
      review R30)                                                           other engine's
T43   Top level: DCI candidates beside UCI jobs     ``top_uci_queue``       BP or an SCL engine busy
      queued on the normal ring                                             whenever a candidate
                                                                            waits, within 300 cycles
T44   Top level, BP list mode: DCIs and a PBCH      ``top_bp_list``         Records vs model, BP
      resolved at attempts 1 to 3, the gate                                 trace with its attempt vs
      allowing and refusing each class, a group                             the model and a second
      whose follower copies ``BP_EXTRA``, a store                           implementation, BP jobs,
      error on the SCL load after four attempts                             ``ECC_UNCORR``,
      (design review R33) and on the reload of                              ``WDOG_EXP``, register
      attempts 1 and 3, ``ERR_BP`` at L = 1 and 2,                          values
      ``BP_LIST`` with BP off and 0, the all-zero
      rule on the first attempt only, registers,
      seed and amplitude, the watchdog restarted
      and expiring in a later attempt
T45   Top level: occasion and carrier-aggregation   ``top_occasion_*``      At most 61,440 cycles,
      targets with ``BP_LIST`` 3 on every BP                                worst of three seeds;
      candidate (design review R31), in the runs                            extra attempts reported
      ``top_occasion_target_list`` and
      ``top_occasion_ca_list``
                                                    (``_s2``, ``_s3``)
T46   Top level: random jobs in the BP list mode,   ``top_random_list_``    Scoreboard, followers'
      ``BP_LIST`` 0 to 3 and ``ERR_BP``, list       ``s1``, ``_s2``         BP fields, the value
      registers written at idle and in flight,                              taken at BP acceptance,
      groups, UCI, aborts, store and cache upsets,                          every list-mode path
      both SCL engines, backpressure                                        reached
T47   Top level: PBCH and single-RNTI DCI slots     ``top_false_list``      Records and BP trace vs
      that carry no codeword, weak (K or more                               model and the list-mode
      small nonzero LLRs) or of AWGN far below the                          reference, no report
      operating point, ``BP_LIST`` 0 and 3,
      ``BP_SHIFT`` 0 to 2, each PBCH slot also
      with BP off
T48   Top level: UCI jobs beside BP-off DCI         ``top_uci_regime``      D of 200 to 739 cycles,
      candidates of N = 128 and 256 that bring                              waits within the bounds
      each engine's SCL requests 200 to 740 cycles                          at that D, records vs
      apart, and a UCI request aged by four SCL                             model, no ``WDOG_EXP``,
      builds taken ahead of an SCL request                                  the aged take reached
T49   Top level: admission rate of each ring, with  ``top_ring_rate``       Records vs model and the
      trains of descriptors that fail a field                               check table, cycles per
      check on each ring alone and on both at                               record in steady state,
      once, and trains of valid UCI jobs on the                             figures reported without
      normal ring                                                           a target
T50   SCL jobs that end with 2 to L alive paths at  ``scl_alive``,          List events and results
      L = 2, 4 and 8, alive paths of equal metric,  ``top_scl_alive``       vs model, the alive path
      and a dead path of smaller metric than every                          of smallest metric
      alive path at the end                                                 reported, dead paths at
                                                                            the end per engine
T51   Top level: UCI jobs beside the shortest       ``top_uci_aging``,      A UCI request aged by
      BP-off DCI candidates (K = E = 36, N = 64,    ``top_uci_aging_``      four SCL builds taken
      L = 1) on both SCL engines, queued behind     ``steady``              ahead of an SCL request,
      two long jobs and in a steady load                                    waits within the bounds,
                                                                            records vs model
T52   Top level, adaptive quantization: each shift  ``top_quant``,          Records vs model with
      from -2 to +4 in each rate-matching mode,     ``top_quant_jobs``      ``Q_SHIFT``, METRIC at
      ties of the shift rule, bytes of -128, slots                          the accumulator bound,
      emptied by the gain, the linked pair of                               UCI output image
      design review R35, groups split by
      ``QUANT``, followers, retries after a store
      error and an SCL expiry, abort in
      mid-accumulation, ``QUANT_M`` between jobs,
      PBCH, UCI with ``QUANT`` set
T53   Top level: random jobs with the adaptive      ``top_random_``         Scoreboard
      mode mixed in, demapper scales 1 to 16,       ``quant_s1``,
      ``QUANT_M`` written at idle, aborts, upsets   ``_s2``
T54   Top level: occasion and carrier-aggregation   ``top_occasion_*_``     At most 61,440 cycles,
      targets with ``QUANT`` 1 on every candidate   ``quant`` (``_s2``,     worst of three seeds
                                                    ``_s3``)
T55   Top level: UCI jobs stopped in their output   ``top_uci_stop``,       Every burst offered gets
      writes by an abort, a UCI expiry and a write  ``uci``                 all its beats, records vs
      error, swept over a burst period, and in                              model, drain, next job
      their payload read                                                    exact, stop bound
T56   Top level: abort, disable, set-up, occasion   ``top_ring_stop``       No descriptor or scan
      scan cut by an abort, completion-write error  (``_long``)             read offered after the
      and aborts after it, on both rings                                    stop, one record each,
                                                                            no drain after FATAL
T57   Top level: one-cycle resets with every path   ``top_scl_edges``,      Records vs model with
      dead in both SCL lists, SCL expiries in       ``scl_short_reset``,    every checker on
      mid-decode with the next job behind           ``crc_track``
T58   Top level: an occasion scan paused by a       ``top_scan_disable``    No descriptor or scan
      ring disable 0 to 60 cycles after the start                           read offered while
      read or 0 to 24 after the first scan read,                            disabled, each slot
      enabled again 0 to 200 cycles later                                   read and scanned once,
                                                                            CI held until the scan
                                                                            ends, records vs model
T59   Top level: two or three occasions fetched     ``top_setup_scan``      No read while disabled,
      ahead of their scans, the ring disabled 0 to                          one record each, no
      60 cycles after the first scan read and set                           follower in a cut
      up again at once or after its reads, then                             occasion, records vs
      new candidates from slot 0                                            model, ``HP_CI`` counts
                                                                            the new descriptors
T60   Top level: ``WDOG_SCL`` written while SCL     ``top_wdog_write``,     Records vs model,
      jobs decode, lowered below and above the age  ``bsched_bp``           ``WDOG_EXP``, interrupt
      reached, near the decode end and raised, one                          cause, expiry cycle by
      and two engines                                                       the limit as it stands
T61   Top level: ``WDOG_BP``, ``WDOG_UCI``, BP      ``top_reg_midjob``      Records vs model with the
      settings, ``QUANT_M``, ``WDOG_SCL``,                                  values of acceptance, no
      ``SCL_EN`` and ``IRQ_ENABLE`` written while                           expiry from a limit taken
      jobs run, and before a retry is accepted                              at acceptance, interrupt
T62   Top level: disable, abort and set-up of       ``top_stop_withdraw``,  No descriptor read
      each ring 0 to 12 cycles after a PI write,    ``dma``                 offered after the stop,
      with descriptor reads waiting in the block                            one record each, next
      (ARREADY low 80 %), on both simulators                                job vs model
====  ============================================  ======================  =========================

The corner cases of the requirements are held by the top-level tests in the following table.

=============================================  ===================================  ===============
Corner case                                    Test                                 Run
=============================================  ===================================  ===============
E exactly at the puncturing-to-shortening      ``puncturing_boundary``              ``top_code``
boundary (16K = 7E, and E one lower)
Repetition saturating every LLR                ``repetition_saturation``            ``top_code``
Every path killed at the first CRC bit         ``paths_killed_at_first_crc_bit``    ``top_corners``
A double-bit ECC error mid-decode with the     ``double_error_mid_decode``          ``top_corners``
next job queued                                ``uncorrectable_retry``              ``top_ecc``
An abort during an AXI burst                   ``abort_during_burst``               ``top_abort``
N = 32                                         ``uci_at_n32``                       ``top_corners``
                                               ``code_lengths``                     ``top_code``
=============================================  ===================================  ===============

Every decode K is at least 36, so a decode job at N = 32 always fails ``ERR_K_N``, and N = 32
is decoded only in the SCL unit run (T11). At the top level it is reached by UCI with A = 12 to
20, in shortening and repetition, because puncturing needs E >= 16K/7, which is above 32. For
the first-CRC-bit case the first parity bit in decoding order is inverted in a noise-free
frame, and a frame is kept only when the model loses every path in the leaf that holds that
bit. The double-bit error is armed through ``ECC_INJECT`` after the SCL engine has accepted
a long L = 8 job, so it lands in a row of the queued jobs that rate recovery writes meanwhile.

Top-level tests drive and observe the ports only, except in the cases below. T28 stamps the
channel store's write handshake (``st_wr_valid``, ``st_wr_ready``, ``st_wr_slot``) and the SCL
engine's job and result handshakes (``scl_job_*``, ``scl_res_*``) inside ``tmg_top``, because
the specified latency starts and ends there. T24 and T26 use the same probe to count SCL passes
and to find the store rows of a retry. The three-bit case of T25 inverts three bits of an
outcome-cache entry in the array of the cache macro's simulation model, right after the
entry is written, because ``ECC_INJECT`` flips at most two bits and SECDED corrects or detects
every such error, so a recheck mismatch cannot be produced through the ports.
T36 reads the BP engine's iteration trace (``trace_valid``, ``trace_iter``, ``trace_g_pass``,
``trace_crc_pass`` and ``trace_flips`` of ``u_bp.u_term``), because the tests of each
iteration's word do not reach the ports. The dead marks do not reach the ports either, so
T36 chooses each SCL case with the model and checks its record. A job that the model ends
early, when no path in the list is alive, must give its SCL result at least 2 cycles per
skipped sort sooner than a full decode of the same code, measured on the scheduler's SCL
job and result handshakes. The split loop takes 4 cycles a sort, and the other half is left
for the engine to wind down. It decodes one job at a time, so every value seen between a job's publication and
its record belongs to that job, and it counts engine jobs with the T28 probe to show that an
empty slot reaches no engine.

T49 drives and observes the ports only. The specification gives no figure for the rate at
which either ring admits descriptors, so the test reports its cycles per record without a
target. Every record must equal the model's prediction, and the status of each rejected
descriptor must also be the one of the check table. A steady-state rate must lie between two
loose bounds: at least 4 cycles a descriptor, the read beats of one descriptor (for UCI jobs,
the write beats of its output and record), and at most the latency of one descriptor alone
from its read to its record, because a ring overlaps the descriptors that it has in flight.
The memory answers at the shortest latency of its model and never pauses a channel, and the
normal-ring train runs once more with every write response 4 cycles later.

T44 reads the BP trace of T36 together with the engine's ``trace_attempt``, and the BP job
and result handshakes of T37, so it decodes one job at a time. The trace of every job it
builds must equal, beat by beat (attempt, iteration, flip count, G-matrix and CRC tests),
the attempts of the model's list mode, and the same attempts computed by a second
implementation written from the interface specification (``dv/tb/bp_list.py``), which also
searches for the inputs on fixed seeds. An uncorrectable row that only a later load of a slot
may meet (the SCL load after the last attempt, or the reload of attempt 1 or 3) is placed by
inverting two bits of the stored row in the array of the store macro's simulation model,
after the earlier loads and before the one aimed at, because ``ECC_INJECT`` acts on a row's
write and every load of the slot would meet it. ``ECC_INJECT`` places the error on the first
load. That BP does not run again after an SCL store error is seen as one BP job and no trace
beat after the BP result, and a reload error resumes at its attempt when the trace holds each
attempt once. The later-attempt watchdog case times the two attempts from the trace stamps of
a first run and then sets ``WDOG_BP`` between them.

T46 reads the scheduler's BP job port (``u_bsched.bp_job_*``, ``bp_job_attempt`` included) to
stamp the cycle in which BP accepted each job, because a list-mode register written while jobs
run applies from the next job that BP accepts (interface section 5.7). A job in flight at such
a write must give the model's record for the old value when BP accepted it before the write,
the record for the new value when BP accepted it after, and either record within three cycles
of the write. A job whose fields match more than one acceptance on the port is left out of this
check. Where chance has not yet taken a list-mode path, T46 chooses a candidate for it on the
model: one that resolves at attempt 0, one that resolves at a later attempt, one that the gate
stops, one that misses every attempt before SCL finds it, and one that SCL misses. The BP
attempts that the model predicts for each chosen candidate, and for each job of a batch that
meets a register write (under the values set before the batch), must equal those of the second
implementation of T44. The run fails when any of these paths, an ``ERR_BP`` record, a follower
that copies a ``BP_EXTRA`` above 0, a retried job, a follower decoded alone after an
outcome-cache upset or a job on each side of a write in flight is missing. At its end T46
aborts the ring once the BP trace of T36 shows an extra attempt (``trace_attempt``) of a job
that misses every attempt, and that job must complete ``ABORTED``, because it has no result
yet.

T47 takes its slots from the sources of the model's weak-input sweep (``python3 -m
tmg_model.far_weak`` in ``dv/model``) and, like T44, decodes one job at a time. A record that
reports a payload for such a slot fails the test after every record has been compared with
the model. BP does not count the CRC pass of an all-zero PBCH word (architecture document,
section 7.4), so the model reports none of these slots. The PBCH tests take slots whose BP
trace on the model decides the all-zero word with the test beside the CRC passed, at
attempt 0 or first at an extra attempt, which BP reported before that rule. The trace up to
that iteration does not depend on the rule.

Which SCL engine decodes a job is free, so the scoreboard takes ``ENGINE`` 2 or 3 for a
record that the model predicts with an SCL result, and every other field must equal the
prediction. The engines it takes are those that ``SCL_EN`` enabled at some time between the
``PI`` write that published the job and the record, with two cycles of overlap at each
``SCL_EN`` write. A follower carries the ``ENGINE`` of its leader's record. T37 to T40 read,
inside ``tmg_top``, the scheduler's per-engine job, result and watchdog lanes
(``u_bsched.scl_job_*``, ``scl_res_*``, ``scl_wdog_pulse``), its rate-recovery start,
code-construction request and BP handshakes, the store loader request of each engine
(``u_scl.ld_req_valid``, ``u_scl1.ld_req_valid``) and the UCI encoder's table request, to
tell which engine ran a job, when the other one loaded and which table builds were
requested. T41 to T43 also read the takes of code construction's two request ports
(``u_bsched.cc_req_valid``, ``cc_req_ready`` and ``cc_req_target``, and
``u_uci_enc.uci_cc_req_valid`` with ``uci_cc_req_ready``) and its table write port
(``u_codecon.tbl_valid`` and ``tbl_target``), which give the sequence of build targets,
because the build order does not reach the ports. An SCL build request is taken as raised by its engine's commit
(``scl_commit_pulse``), up to two cycles early, and a BP request is seen only while the
scheduler offers it. Every top-level run also reads the scheduler's ``scl_commit_pulse`` and
``scl_commit_kind``: a commit to an engine that ``SCL_EN`` does not enable, or a tie given to
SCL1, fails the test. T37 checks that every commit starts on its engine, and it checks each
commit with no start, result, other commit or ``SCL_EN`` write within three cycles against
the choice rule, from the engines' jobs as the probe sees them. The other commits are left
out of that check, because the probe's stamps may lie a cycle off the scheduler's view.

T48 reads the same ports as T41 to T43. It publishes its DCI candidates at a fixed pace,
because an engine that runs dry takes its next two commits only a build and a start apart,
which would bring D below 200 cycles. It fails unless D lies from 200 to 739 cycles and a UCI
request aged by four SCL builds is taken while an SCL request waits. With BP off that take
needs D of at most three decode builds, because an engine raises its next request only after
its last build, so the run is a known issue.

T51 reads the same ports as T48 and loads both SCL engines with the shortest BP-off DCI
candidates that pass the field checks (K = E = 36, N = 64, L = 1), whose decode builds take
30 cycles. In ``top_uci_aging`` each burst publishes two long candidates (K = 164, E = 864,
N = 512, L = 8), one for each engine, and twelve short ones whose first parity bit in
decoding order is inverted, so that each short job ends at that bit after 22 to 25 cycles.
The short jobs fill the store while the long ones decode, and once those end, each engine
raises its next request about 5 cycles after its own build and the two keep code
construction busy. One UCI job a burst is published 700 to 1,000 cycles after both long jobs
start, and the run fails unless a UCI request aged by four SCL builds is taken while an SCL
request waits. The early-ended jobs finish faster than the completion writer writes their
records (a median of 32 cycles a record in this run), so the last candidates of a burst wait
up to 192 cycles for their records with both engines idle. The idle limit of T43 is left out
of this run for that reason, and the delays are reported. Of its 13 UCI requests, four were
aged by four SCL builds and two of those were taken ahead of a waiting SCL request, and the
worst UCI wait was 151 cycles and 5 builds (``make test SELECT=top_uci_aging``).
``top_uci_aging_steady`` is a known issue: under a steady load of the same jobs, rate recovery starts one job every 35 to 49 cycles and
an engine raises its next request only when its active job ends (83 to 86 cycles for a full
decode), so code construction is free about 11 cycles in every 41 and takes every UCI request
after at most one SCL build.

T52 to T54 drive and observe the ports only, except that T52 stamps SCL acceptances with the
probe of T28 in its watchdog case. Each ``QUANT_M`` value is written with every record of
earlier jobs written, because a write with jobs in flight may reach any of them. T52 builds
each case on the model before it is published and fails when the model does not give the
case its intended shift or outcome. For each shift and mode the M that gives the shift on an
AWGN frame is chosen on the model. The ties set 4S = P M 2^(s+2) exactly and one magnitude
below it. The bytes of -128 sit in a buffer whose S would reach the tie if they counted as
128, so the shift shows how they are read. The R35 pair puts its +127 and -127 bytes at a
position whose sent bit is 1 and whose LLR the model's METRIC shows, so an unsaturated sum
(16 in place of 8 at s = +4) changes the record. The emptied slot has K - 1 sums of 127 and
every other received sum 1, which the shift of +4 rounds to 0, beside the same bytes with K
sums of 127 and in mode 0. A job whose LLR read is in flight at an abort must complete
``ABORTED`` with ``Q_SHIFT`` 0 (interface section 5.6), and the same bytes are decoded again
after the drain. UCI output images are compared with the model as in T33.

3. Cover points
===============

The cover points are sampled with cocotb-coverage in every top-level run. A bin is taken
from what the block shows at its ports (completion records, register reads and memory
writes) together with the descriptor and buffers that the testbench sent. Where the record
does not tell which rule applied, such as the termination rule that ended a BP pass or the
leaf in which the last SCL path died, the bin is taken from the model's prediction for that
job, and only when the record equals the prediction. An injected store or cache error is
credited to the last armed ``ECC_INJECT`` setting when a count, ``ECC_FIRST``,
``IRQ_STATUS`` or a record shows an error of the kind that setting makes. A job is counted
as retried by the SCL watchdog only when no uncorrectable store injection was armed in the
test before its record, because both causes set ``RETRIED``.

Each run writes every point and bin with its hit count to ``cover_points.json`` in its run
folder, after every record and at the end of every test, whether the test passed or not.
``dv/coverage/cover_points.py`` merges the files of the given run folders into one report,
which lists each bin with its hits and the runs that hit it:

.. code-block:: text

   python3 dv/coverage/cover_points.py --report FILE RUN_DIR...

The script exits with a non-zero status when a run folder has no readable file, when a
bin is not hit, or when a row of ``dv/coverage/cover_exclusions.txt`` names no bin or names
a bin that was hit. That file lists the bins that no stimulus can reach, and those that
only an event as rare as a false report can reach, each with its reason.

The cover points are given in the following table.

====  ===================================================================================
No.   Cover point
====  ===================================================================================
C1    Every job type on its ring, and on the wrong ring
C2    Every field-check status code
C3    log2 N from 5 to 9 for decode, each with puncturing, shortening and repetition
C4    E exactly at 16K = 7E
C5    Every list size, with a job ending early because every path was killed
C6    Each SCL leaf type (Rate-0, Rate-1, repetition, SPC) at sizes 1 to 32
C7    An LLR read error and a descriptor read error, each of SLVERR and DECERR
C8    Abort with a read burst in flight, and abort with an empty ring
C9    Completion ring full, then drained by firmware
C10   Ring wrap with a phase change
C11   A linked candidate
C12   Reset with reads outstanding and a write burst half sent
C13   Every BP class, both converged rules, both unconverged rules, all-zero BP input
C14   Each termination mode (G-matrix, CRC, both), with a resolved pass and a miss
C15   Each BP input shift (0, 1 and 2) on a pass that iterates
C16   The smallest and the largest BP scale (1 and 16) on a pass that iterates
C17   A group of one, a group with followers, a fifth RNTI that starts a group
C18   Cache hits found and not found, and a follower decoded alone for each cause
C19   Per-member filtering that drops a found RNTI, at a leader and at a follower
C20   Abort with followers, one completing from its leader and one aborted
C21   BP expiry sent to SCL, SCL expiry retried and then failed, UCI expiry
C22   Store and cache errors, corrected and uncorrectable, injected once and persistently
C23   UCI with CRC6 and CRC11, one and two code blocks, with and without PC bits, odd E
C24   UCI repetition, puncturing and shortening, and the largest E for one and two blocks
C25   Corner cases of the requirements that the points above leave out
C26   Dead SCL paths at the end of a job, 0 to L, for each list size
C27   Dead SCL paths after each leaf check that kills a path, 1 to L, for each list size
C28   The tests of a BP iteration's word: a CRC pass with the G-matrix test passed, a CRC
      pass on an unchanged word that fails the G-matrix test, a CRC pass with neither, and
      a CRC fail
C40   Each SCL engine's results: found, not found, ``ERR_ECC`` and ``ERR_WATCHDOG``
C41   Each commit choice of the scheduler for each engine: the only engine that could take
      the job, an idle engine over a busy one, the engine whose job started earlier, and a
      tie given to SCL0
C42   Each ``SCL_EN`` state held over a job from its publication to its record (both, SCL0
      alone, SCL1 alone), a write of 0 read back as 0x1, and each engine finishing a job
      after it was disabled
C43   Each ``BP_EXTRA`` from 0 to 3 on a job with ``BP_LIST`` above 0
C44   Each gate decision of the list mode: converged, oscillation and unconverged misses,
      each let through and refused
C45   Each class that ends an attempt after the first: resolved, converged, oscillation,
      unconverged and watchdog
C46   Each shift s from -2 to +4 in each rate-matching mode
C47   ``QUANT`` 0 and 1 in one occasion, and two candidates that differ only in ``QUANT``,
      both decoded
C48   A follower that copies a negative and a positive ``Q_SHIFT``
====  ===================================================================================

C40 and C42 are taken from the records of jobs that an SCL engine completed, followers left
out, and C42's states from the ``SCL_EN`` writes of the test. C41 is taken in every cycle in
which ``scl_commit_pulse`` is set, with ``scl_commit_kind`` 0 to 3 for the four choices in
the order above.

C25 has four bins: a repetition-mode job whose sum at every circular-buffer position passes
+/-31 and ends saturated, a job whose last SCL path dies in the leaf that holds the first
CRC bit in decoding order, an uncorrectable store error on a job with the next job of its
ring already published, and a UCI job at N = 32. The other corner cases of the requirements
are C4 and C8.

C26 and C27 read the dead marks of both SCL engines' lists (``u_list.dead_reg`` in
``u_scl`` and ``u_scl1``), and C28 the BP trace, in every top-level run. C26 is taken at each
SCL result with status ``OK`` or ``NOT_FOUND``, and C27 after each leaf check of such a job at
which the number of dead paths rose. C28 is taken at each beat of the BP trace. Every legal
code has at least six information bits up to its first parity bit in decoding order, so the
list is full at the first check for every list size, and a dead path keeps its slot, so the
dead and alive paths at the end of a job add up to L. Fewer than L - 1 dead paths at the end
leave two or more paths alive, which are that many CRC-valid words for the job's RNTIs. A
frame sent for one RNTI gives them only at about the false-report rate, so T50 builds such
inputs and hits those bins in ``top_scl_alive``. Its words are (payload, RNTI) pairs of the
code K = 36, E = N = 64: up to four RNTIs b, b ^ x, b ^ y and b ^ x ^ y, where x and y invert
one scrambled parity bit each, and optionally a second payload that differs from the first
by a word of the single-RNTI code. The parity bits and the payload step are chosen so that
the codewords of all eight pairs differ in the fewest positions (26 or 27 of 64). Every position
where the words agree gets a byte of +/-24 and every other position a value drawn from
-w to w (w from 0 to 6), and the model picks, on fixed seeds, the inputs whose list ends with
each wanted number of alive paths. At L of 2 or more the last leaf of every code ends with a
sort, so the list at the end is in metric order and the rule's choice is the first alive slot.

C43 to C45 are taken from the records of decoded jobs with BP on and ``BP_LIST`` above 0,
followers left out. C43 and the class of the last attempt come from the record itself. The
gate decisions and the classes of the attempts between the first and the last come from a
replay of the job's attempts by the second implementation of T44, taken only for a record
equal to its prediction, and a replay that ends otherwise than the record fails the test.

C46 to C48 are taken from records with ``STATUS`` ``OK`` or ``NOT_FOUND``, C46 from jobs with
``QUANT`` 1 that ran their own rate recovery and C48 from followers. Every bin of C46 can be
reached with a legal E and K, so none is excluded: M = 0 gives s = +4 in every mode, and bytes
whose mean magnitude is below M/2 give s = -2.

