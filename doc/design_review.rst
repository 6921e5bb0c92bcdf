.. ---------------------------------------------------------------------------
.. design_review.rst : faults found in the plan and their tests
.. ---------------------------------------------------------------------------

==========================
Temagami-FEC design review
==========================

1. Scope
========

The plan was reviewed by working concrete cases through it: requests that meet on one
state, full queues, and errors and resets in the middle of an operation. The R cases come
from the review of the plan before design, and the S cases from a second review of the
record, occasion and error handling. R18 to R23 come from the review of the false-report
rules, whose first version compared the decided word's discrepancy with a fraction of the
slot's LLR magnitude, and R18, R22 and R23 fell with that test. R28 was measured on the
list-capacity rule of R20, which the dead marks replaced. R29 to R34 come from the review of
the build order of code construction and the BP list mode, R35 to R39 from the review of the
adaptive LLR quantization, R40 to R45 from a review of the points that release 1.4 left
open (R39 also applies to the false-report run of release 1.4), and R46 to R50 from a
review of release 1.5's stops, checkers and port budgets. Each fault that held is listed below with its
severity, the fix, and the test or run that covers it. A row without a test says so.

2. Findings
===========

The findings are given in the following table. Severity is high for a false, lost or wrong
result, medium for a hang or a missed bound, and low for a loss of performance.

====  ========================================  ========  ======================================  ==================================
No.   Failing case                              Severity  Fix                                     Covered by
====  ========================================  ========  ======================================  ==================================
R1    A steady stream of DCI candidates keeps   High      Priority is applied once, at commit to  ``bsched`` ``test_priority_bound``
      a PBCH job from ever being committed,               an engine's next-job buffer; a waiting  and the scheduler checker's bound
      because a normal job waited for an idle             normal job is committed after at most
      engine.                                             8 high-priority commits; SCL keeps one
                                                          queue per ring.
R2    Two candidates with equal CCE, level and  High      The group key holds the LLR buffer      ``front_cmd_occ``
      size but different LLR buffers are                  address, CCE, level, N, K, E, list      ``test_grouping``
      merged, and one decodes the other's                 size and BP settings; the group
      LLRs; a group decoded with the leader's             decodes with the union of RNTIs, at
      RNTIs alone misses a DCI sent to a                  most four, and a fifth starts a new
      follower's RNTI.                                    group.
R3    A UCI descriptor with A outside 12 to     Medium    UCI field checks of their own           ``front_cmd``
      1,706, E too small or a code block above            (``ERR_K``, ``ERR_UCI_CB``,             ``test_field_checks``;
      N reaches the encoder and hangs it or               ``ERR_ALIGN``) before acceptance; the   ``top_errors``; ``uci``
      writes a wrong buffer.                              encoder has a watchdog.                 ``test_watchdog``
R4    One completion order across both rings    Medium    Order is kept per ring; records carry   ``top_mixed``; the scoreboard
      makes every DCI record wait behind a                ring and sequence number and the rings  matches by ring and sequence
      slow PBCH decode.                                   interleave freely.
R5    For N up to 256, two positions of one     Medium    The drain takes up to two cycles per    ``ratercv`` ``test_offsets`` for N
      16-LLR store row fall in one accumulator            row for N up to 256.                    = 32 to 512
      bank, so a one-cycle drain needs two
      reads of one bank.
R6    An occasion-start descriptor that fails   High      The start descriptor completes with     ``front_cmd_occ``
      a check or a read loses the occasion                its error and the rest of the occasion  ``test_start_not_grouped``;
      flag, so the rest waits for a scan that             is processed ungrouped in ring order.   ``front_cmd``
      never starts or joins a stale occasion.                                                     ``test_field_checks``
R7    A reset with reads outstanding lets a     High      ``rst_n`` also resets the interconnect  ``dma``
      late response from before the reset                 and memory; every VALID and READY is    ``test_reset_mid_traffic``;
      reach the new job, and an APB access in             low in reset; PREADY is low in reset    ``top_reset``
      the first cycle after reset is lost.                only.
R8    An uncorrectable upset in a group         High      The leader is retried once from         ``top_occasion`` ``occ_leader_upset``
      leader's slot completes the leader with             memory, and the outcome cache is
      an ECC error, and its followers lose                written when the leader's record
      their DCI.                                          retires, after any retry.
R9    With truncating scaling, no input         High      Scaling rounds on the magnitude,        ``make bp-target``
      headroom and a fixed cap, BP resolves               channel LLRs enter through a 0 to
      far fewer than 80 % of DCIs within 8                2-bit shift, and cap, scale, shift and
      iterations at the SCL BLER 1e-3 point.              thresholds are chosen on the bit-exact
                                                          model.
R10   The SCL latency figure counts the BP      Medium    SCL latency is measured from the last   ``make scl-latency`` (unit run, BP
      pass of the same job, so a BP miss near             LLR stored with BP off; the figure      off; ``top_latency``
      its cap puts SCL over 1,200 cycles.                 with BP on is given beside it.          ``scl_latency_top``, BP off and on)
R11   With a 3-cycle sorter the split loop      High      The sorter has a latency of 2 cycles,   ``sorter`` unit tests;
      takes 5 cycles and 124 splits exceed the            so the split loop repeats every 4       ``scl_latency``
      SCL budget.                                         cycles.
R12   A leader whose second descriptor fetch    High      A follower copies only a decode         ``front_cmd_occ``
      returns SLVERR is never decoded; its                outcome; otherwise it is decoded as a   ``test_leader_fetch_error``,
      follower waits for a cache entry that               job of its own.                         ``test_read_errors_in_occasions``
      never comes, or copies the error.
R13   A later occasion's scan rewrites the      High      Role, leader index and union are        ``front_cmd_occ``
      group table while an earlier leader                 copied into each job's context at       ``test_occasions_back_to_back``,
      still waits, so it decodes without a                admission; the next scan starts only    ``test_abort_in_scan``,
      follower's RNTI; the same after a retry             after every candidate of the previous   ``test_reset_in_scan``
      or an abort in mid-scan.                            occasion is admitted; abort and ring
                                                          set-up clear occasion state.
R14   A leader has decoded a follower's DCI     Medium    A follower whose leader has a decode    ``front_cmd_occ``
      but its record has not retired when the             outcome counts as finished and          ``test_abort_keeps_finished_leader``
      ring is aborted; the follower completes             completes from it.
      ABORTED and the DCI is lost.
R15   A 3-bit upset in an outcome-cache entry   High      Every follower record that reports a    ``front_cmd_occ``
      is miscorrected and a follower reports a            match passes the final CRC recheck      ``test_cache_upset`` (three-bit
      payload that fails its CRC.                         with its RNTI; a mismatch is treated    case)
                                                          as an uncorrectable entry.
R16   A weak PBCH with every LLR in [-1, +1]    High      The shift rounds symmetrically on the   ``bp`` ``test_classes``; ``top_bp``
      and a BP shift of 2 gives an all-zero BP            magnitude, and an all-zero BP input     ``bp_weak_pbch``
      input that decodes to the all-zero MIB              makes the pass a miss that goes to SCL
      and passes CRC24C.                                  with the unshifted LLRs.
R17   The BP watchdog's reset value (4,096      Low       Each watchdog's reset value covers its  ``top_watchdog``
      cycles) is shorter than a legal                     engine's longest legal job              ``bp_watchdog_longest_pass``
      63-iteration pass at N = 512, so that               (``WDOG_BP`` 0x02000); expiries are
      pass ends as a watchdog miss.                       counted in ``WDOG_EXP``, apart from
                                                          recheck mismatches.
R18   One discrepancy threshold per job type    High      The discrepancy test was dropped, and   Fell with the discrepancy test; the
      fails both ways: a true DCI at E = 864              false reports are bounded by the CRC    CRC bound is measured by ``make far``
      near BLER 1e-2 shows a discrepancy of               itself (R20).
      about 0.17 of the LLR magnitude and the
      best noise word at E = 216 about 0.12,
      so a threshold that keeps the first
      passes the second.
R19   A PBCH slot with only a few nonzero LLRs  High      A slot with fewer than K nonzero LLRs   ``top_false`` ``empty_slots``,
      lets SCL return a word that agrees with             outside punctured and shortened         ``empty_leader_follower``;
      all of them, here the all-zero codeword,            positions completes as not found        ``ratercv`` ``test_empty_slots``
      which passes the PBCH CRC, so a false               without a decode.
      MIB is reported.
R20   K = 64, E = 108: the 16 scrambled bits    High      A killed path's slot is not refilled,   ``top_false``
      fall in two or three leaves with splits             so every parity bit is a test (the      ``noise_list_fills_with_dead``,
      between them, each split refills the                dead marks of R28). BP's CRC test       ``scrambled_bits_in_several_leaves``,
      list after the kills, and a noise                   counts only a word that also passed     ``dead_count_values``,
      candidate reaches a report at roughly               the G-matrix test or is unchanged from  ``bp_crc_pass_not_counted``; ``bp``
      1e-3 to 2e-2.                                       the previous iteration.                 ``test_second_test``; ``make far``
R21   The false-report estimate multiplied      Medium    The estimate runs the decoder that      ``make far``; model tests
      words that had already passed the                   reports, counts each CRC bit once and   ``test_leaf_bits_cover_every_parity_bit_once``,
      scrambled bits by 2^-16, charging the               states its method, and the reports      ``test_full_list_is_charged_l_r_2_24``,
      CRC twice and coming out about 65,536               seen are given beside it.               ``test_refilled_slots_exceed_the_target``
      times low.
R22   The 6-bit saturation of channel LLRs and  High      Fell with the discrepancy test. The     ``top_false`` ``demapper_scales``
      repetition sums lowers the LLR magnitude            CRC rules of R20 do not depend on the   (scales 2, 4 and 8)
      sum of a strong true word by about a                LLR scale.
      third while its discrepancy stays, so a
      fifth of correct DCIs at E = 216 fail a
      fixed threshold at a larger demapper
      scale.
R23   A rejected SCL word, CRC-valid by         High      Fell with the discrepancy test: a       Fell with the discrepancy test
      construction and cached as not found,               not-found outcome never holds a
      turns into a found outcome under a                  CRC-valid word.
      miscorrected 3-bit upset and passes the
      follower's CRC recheck.
R24   N = 512, K = 164, BP off, while the       Medium    Decode builds go before UCI builds,     ``top_latency_ca`` and
      other SCL engine loads and a BP and a               oldest first; a BP-off job is           ``top_latency_ca_short``
      UCI build wait in code construction:                committed at dispatch when a next-job   ``scl_latency_contended``
      the tables arrive 260 cycles after the              buffer is free, so its tables are       (``make scl-latency``);
      last LLR and the load waits 96 cycles               built during the fetch; the latency     ``codecon_uci``
      for the port, so SCL takes about 1,370              is measured under that contention.      ``test_build_order``;
      cycles.                                                                                     ``bsched_scl2``
                                                                                                  ``test_bp_off_commit_at_dispatch``
R25   Both SCL engines disabled: queued BP      Medium    ``SCL_EN`` never holds two zeros; a     ``top_scl2`` ``write_zero``;
      misses keep their store slots, no fetch             write that would clear both bits        ``top_registers``;
      finds a slot, BP idles, the normal                  leaves SCL0 enabled.                    ``front_regs``
      ring's PBCH never starts and both rings                                                     ``test_scl_enable``
      stop.
R26   Both SCL engines busy with full next-job  Low       None: SCL is then the bottleneck. The   ``top_occasion_ca`` and
      buffers and two BP misses queued: all               carrier-aggregation run reports how     ``top_occasion_ca_side``
      eight store slots are held and BP waits             often all eight slots are held.         (``make occasion-ca``)
      for an SCL start.
R27   SCL0 has just started a long job and      Low       An idle engine is chosen first, then    ``top_scl2`` (commits that
      SCL1 is nearly done, both next-job                  the engine whose current job started    no other event is near are
      buffers free: the oldest job goes to                earlier, then SCL0.                     checked against the rule;
      SCL0 on the tie and finishes about 900                                                      cover point C41); every
      cycles after the next one, whose record                                                     top-level run (a tie given
      waits for it.                                                                               to SCL1 fails); ``bsched_scl2``
                                                                                                  ``test_choice_rule``
R28   K = 64 at the SNR of BLER 1e-2 with the   High      A killed path is marked dead and keeps  ``make bler``; ``top_false``
      list capacity of R20: kills at the first            its slot, its children inherit the      ``dead_paths_hold_most_of_list``,
      parity bits lower the capacity for the              mark and compete by metric, only alive  ``alive_path_pushed_out``,
      rest of the job, so the list decodes                paths are chosen, and the job ends      ``every_path_killed_at_first_crc_bit``;
      like a list of two or three, and the gap            when no path in the list is alive. The  model tests
      to the floating-point list-8 decoder                list never depends on a CRC outcome,    ``test_dead_paths_keep_their_slots``,
      grows to 0.39 dB at E = 216 and 0.47 dB             so the false-report bound stays         ``test_alive_path_pushed_out_ends_not_found``,
      at E = 864, against 0.25 dB.                        L R 2^-24.                              ``test_final_choice_takes_smallest_alive_path``
R29   Carrier aggregation with BP on: BP, SCL0  Medium    A UCI request goes before the next BP   ``codecon_uci``
      and SCL1 keep a decode build request                build once two BP builds have passed    ``test_uci_wait_scl_without_gap``,
      pending without a gap, decode builds                it, and before the next SCL build once  ``test_uci_wait_short_scl_jobs``,
      always go first, and a UCI job's table              four SCL builds have, so it waits for   ``test_uci_wait_full_bound``,
      request waits until the load ends, so               at most seven builds (720 cycles).      ``test_uci_wait_long_scl_jobs``;
      its watchdog can expire although nothing                                                    ``top_uci_wait`` (steady decode
      is wrong.                                                                                   load, ``WDOG_UCI`` at reset and at
                                                                                                  1,220)
R30   SCL1 job, N = 512, K = 164, BP off, E =   Medium    SCL builds go first, oldest first,      ``codecon_uci``
      257, committed at dispatch while a                  then BP builds, and UCI builds last. A  ``test_scl_after_aged_uci``,
      decode build runs, with a UCI request               UCI request aged by two BP builds       ``test_build_order``;
      aged past two decode builds and an older            passes BP builds only. An SCL job's     ``bsched_order``
      BP build pending: the UCI and BP builds             tables wait for the build in progress   ``test_scl_tables_first``;
      go first, and its tables arrive more                and the other engine's SCL build, and   ``top_uci_wait`` (every SCL wait
      than 90 cycles after its last LLR.                  for one UCI build only when one         checked); ``top_latency_ca`` (full
                                                          engine's SCL requests come less than    contention in every trial, ``make
                                                          740 cycles apart.                       scl-latency``);
                                                                                                  ``top_uci_wait_r30`` reaches no
                                                                                                  aged UCI request at the top level
                                                                                                  (known issue)
R31   A 48-candidate occasion with the list     Medium    The mode improves BP's own decoding     ``make bp-list``; ``make
      mode on: BP is the bottleneck (46 noise             and is set per job for jobs likely to   occasion``
      candidates at about 770 cycles), noise              carry a codeword. The gate holds noise  (``top_occasion_target_list``,
      candidates reach SCL whatever BP does,              candidates to a mean of 0.142, 0.005    ``_s2``, ``_s3``); ``make
      and only the SCL decode of a missed                 and 0.000 extra attempts at E = 108,    occasion-ca``
      transmitted DCI can be saved, while each            216 and 864 against 0.25, and the       (``top_occasion_ca_list``,
      noise attempt adds about 770 cycles.                occasion and carrier-aggregation        ``_s2``, ``_s3``); ``top_bp_list``
                                                          targets are measured with BP_LIST = 3   ``list_gate``; ``bp_list``
                                                          on every candidate.                     ``test_gate``
R32   DCI with L = 1, R = 1, BP_LIST = 3: four  Medium    BP's allowance stays L R 2^-27 for      ``front_cmd``
      BP passes reach about 2.5e-8 against                every L and R. BP_LIST above 0 with L   ``test_bp_list_check``;
      BP's allowance L R 2^-27 = 7.5e-9, and a            below 4 is rejected with ERR_BP, and    ``top_bp_list``
      false-report run only at L = 8, R = 4               ``make far`` runs the list mode at L =  ``list_field_checks``; checker
      hides it behind the flat 2^-22.                     4 and L = 8.                            ``a_job_bp_list_needs_list``;
                                                                                                  ``make far``
R33   A job misses all four BP attempts, then   Low       A retry after BP has finished goes to   ``top_bp_list``
      its SCL load finds an uncorrectable row:            SCL and keeps the BP fields. A store    ``list_store_errors`` (SCL load
      the retry restarts BP at attempt 1 and              error on the reload of attempt a        after four attempts, reloads of
      repeats four misses whose outcome is                resumes BP at attempt a.                attempts 1 and 3); ``bp_list``
      fixed by the LLRs and the seed, about                                                       ``test_reload_error``;
      3,100 cycles on the bottleneck and five                                                     ``bsched_bp``
      loads' exposure to another upset.                                                           ``test_bp_list_fields``
R34   BP_ATTEMPTS of 2 bits must hold 0 (no     Low       The record gives BP_EXTRA, the extra    ``top_bp_list`` ``list_resolved``,
      BP) and 1 to 4 attempts, so four                    attempts run (0 to 3), and BP_CLASS     ``list_group`` (a follower copies
      attempts read as no BP.                             not run marks a job without BP.         BP_EXTRA); ``front_cmd_occ``
                                                                                                  ``test_bp_list_in_key``;
                                                                                                  scoreboard field compare in every
                                                                                                  top-level run
R35   Linked AL16 pair, E = 1,728, N = 512:     Medium    The adaptive accumulator saturates at   ``ratercv``
      the primary buffer gives +127 four times            +-511 at every add in mode 0's fixed    ``test_quant_saturation_order``;
      at one position (508), the linked one               order (primary, then linked, each in    ``top_quant``
      +127 (saturates at 511) and three times             rate-matching order), and the model     ``accumulator_bound`` (the R35
      -127, giving 130; summed without                    follows it.                             vector); model self-check
      saturation it is 254, so at s = 4 the                                                       ``test_block_quant``
      LLR is 8 instead of 16, and a rule
      claimed to be order-free is not.
R36   Linked AL8 pair, E = 864 each, c = 4,     Medium    The mean is taken per received          ``make quant`` (linked pairs at E
      near BLER 1e-2: the mean magnitude per              position, P = min(E, N), over the       = 864, c = 4 and 16); ``ratercv``
      byte is about 2.1, so a per-byte rule               magnitudes of every received byte,      ``test_quant_every_shift``;
      picks gain 4, and the four-byte sums                primary and linked.                     ``top_quant`` ``shift_per_mode``
      clip at 2 nats on about a fifth of the
      repeated positions, where mode 0 never
      clips.
R37   A job with mean 10 and M = 8 (s = 0) is   Medium    M is sampled when a job's accumulation  ``top_quant``
      retried from memory after an                        starts and written only while no        ``retry_keeps_shift`` and
      uncorrectable row, and firmware writes M            decode job is in flight; which jobs a   ``target_between_jobs``; the
      = 5 before the retry's last byte, so the            write at another time reaches is free.  testbench's QUANT_M write fails
      retry picks s = 1 and decodes other LLRs            The BP list-mode registers follow the   with a job in flight
      than the model expects.                             same rule.
R38   "Nearest to M on a log2 scale" needs      Low       s is the largest j from -2 to +4 with   ``ratercv`` ``test_quant_ties``;
      thresholds at M 2^(j + 1/2), which                  4S >= P M 2^(j+2), exact in integers,   ``top_quant`` ``ties``; cover
      comparisons with P M 2^j cannot give,               so the mean after the shift lies in     point C46 (every s in every rate-
      and the shifted product truncates for j             [M, 2M).                                matching mode)
      < 0, so a model and an RTL written from
      the plan's two sentences disagree.
R39   A design that meets L R 2^-24 exactly     Low       Reports seen pass when they are within  ``make far``, ``make far-short``;
      reports at least once in 100,000                    the 99 % Poisson bound of the count     model self-checks of the bound in
      candidates with probability 17 %, so a              that the allowance gives for the run's  ``test_far``
      false-report run that fails on any                  candidates, and the estimate must be
      report seen fails a correct design about            within the allowance.
      one run in five; ``make far`` on release
      1.4 saw one such report.
R40   ``make ci`` on a clean clone takes 3,509  Low       A mutant starts once its own run has    ``make ci`` (the README's last
      s on 8 cores, twice the half-hour aim,              passed, runs the shortest run that      full run)
      because every mutant and the coverage               kills it and stops at its first failed
      builds wait for the whole of ``make                 test; coverage runs beside ``make
      test`` and several mutants run a top-               test`` with models built once.
      level run.
R41   A completion-ring set-up drives           Medium    The completion writer keeps its own     ``front_cmd``
      ``cq_base`` from the register file                  copy of the ring base, loaded on the    ``test_cq_setup_moves_records``;
      straight into the completion writer's               set-up pulse, which the register file   ``make synth-tmg_cmd``; ``make pnr
      address register, and the unit synthesis            raises in the first cycle that shows    PNR_TOP=tmg_cmd``
      of ``tmg_cmd`` misses ideal clocks by               the new base.
      5.6 ps.
R42   The command processor's branch coverage   Low       Every uncovered branch was examined:    ``front_cmd_cov``; ``make
      alone is 89.5 %, and its uncovered                  the reachable ones get a test, and      coverage``
      branches were never examined, so a dead             each unreachable one an exclusion with
      or untested branch can hide there.                  its reason. Coverage holds each unit
                                                          to 90 % on its own.
R43   The whole top meets the layout estimate   Medium    The worst SCL paths were restructured   ``make synth``
      by 3.6 ps against the 150 ps margin, and            (hard decisions held in the engine,
      syntheses of nearly equal RTL differ by             payload sources and table reads
      up to 150 ps, so the next change can                registered, store request from
      fail it.                                            registers). The margin is not reached
                                                          and is listed as a known issue.
R44   The cover bins of an SCL job that ends    Low       Inputs with two CRC-valid words that    ``scl_alive``; ``top_scl_alive``;
      with two or more alive paths are                    differ in 26 or 27 of 64 positions,     cover point C26
      excluded as needing two CRC-valid words,            weak LLRs there and strong ones
      so the final choice among alive paths               elsewhere, at L = 2, 4 and 8,
      and the skip of a dead path of smaller              including a dead path of smallest
      metric are never exercised.                         metric; the exclusions are removed.
R45   No top-level load ages a UCI request by   Low       Short SCL jobs queued behind two long   ``top_uci_aging``;
      SCL builds, so the order of R30 is                  ones on both engines age UCI requests   ``top_uci_aging_steady`` (known
      checked only by unit runs, and two top-             by four SCL builds. Under a steady      issue)
      level runs fail as known issues.                    load of the shortest jobs rate
                                                          recovery paces the builds and no UCI
                                                          request waits behind more than one.
R46   A UCI job stopped by an abort, its        High      The FIFO is emptied after a stop only   ``top_uci_stop``; ``uci``
      watchdog or a write error while a burst             when no request waits and no beat is    ``test_stop_meets_write_request``,
      request waits for the DMA loses that                owed, and nothing is requested from     ``test_stop_meets_read_request``
      burst's beats from its FIFO, and the                the stop cycle on; checker assertions
      write channel then waits forever for                for both.
      them, so no record of either ring is
      written again.
R47   Descriptor and scan requests already      High      The register file flags a stopping      ``top_ring_stop`` (``_long``),
      handed to the DMA are offered on AR                 write in its setup phase, the DMA read  ``top_scan_disable``,
      after an abort, disable, set-up or                  clients withdraw requests not yet       ``front_cmd_cov``
      HALTED, so a set-up ring reads its new              offered, and the fetch, tracker,
      slots with old reads and a descriptor               reorder buffer and scan step back. A
      gets two records.                                   disable pauses a scan until the ring
                                                          is enabled again, and a start fetched
                                                          before a set-up starts no scan.
R48   An idle ring aborted after a              Medium    ``drain_done`` is masked by the halted  ``top_ring_stop``
      completion-write error drains, while                state.                                  ``abort_after_fatal_hp``, ``_np``
      such a ring must never drain.
R49   Two bound checkers stop legal runs: a     Low       A reset counts as a job start in the    ``top_scl_edges``;
      one-edge reset after every SCL path                 SCL checker, and the tracker checker    ``scl_short_reset``; ``crc_track``
      died, and a leaf fold of an ended job               states that a fold meeting a start is
      meeting the next start after an SCL                 dropped.
      expiry.
R50   The unit port budgets (500 ps in, 500 ps  Medium    Budgets of 800 ps in and 1,194 ps out   ``make pnr-top-check``; ``make
      out) let two unit layouts that each pass            that add up to the cycle less the       pnr``
      accept a path of almost 3 ns between                setup uncertainty, input minimum 30
      units, and unit inputs assume a hold of             ps, 300 ps for a path through a unit,
      50 ps that neighbours hold only to 30               and a check of the top's logic between
      ps; the top is never laid out, so no                the routed units on their timing
      check covers these paths.                           models. The scheduler takes a slot's
                                                          ring before its abort input, so that
                                                          its path to a result ready fits the
                                                          300 ps.
S1    Two grouped candidates list 0x1234 and    High      The cache stores the unfiltered group   ``front_cmd_occ``
      0xFFFF and the DCI carries 0xFFFF;                  outcome; every member's record, the     ``test_grouping`` (own-list
      filtering the leader's outcome before               leader's too, is filtered against its   filter)
      the cache write loses the follower's                own list.
      DCI.
S2    Firmware polling the phase bit reads a    High      The record is written with the old      ``front_cmd``
      record after its first beat landed, so              phase, then its first word with the     ``test_results_out_of_order``;
      new status meets an old payload.                    new phase after the first response;     ``top_decode`` ``PhasePoller``
                                                          the interrupt follows the second
                                                          response.
S3    A job whose last LLR burst returns        High      A job is offered only when its slot is  ``bsched``
      SLVERR was already committed with its               full; a read error or abort cancels     ``test_read_error_during_build``;
      tables, and the next job is decoded with            the commit and discards the engine's    ``scl`` ``test_discard_next``;
      the wrong tables.                                   next table set.                         ``top_read_errors``
S4    An occasion count of 10 with 9 visible    Medium    ``ERR_OCC_VISIBLE`` on the start        ``front_cmd``
      descriptors hangs the scan or reads a               descriptor; the rest are processed      ``test_field_checks``;
      stale descriptor.                                   ungrouped.                              ``top_errors``
S5    A blanked PBCH occasion (all LLRs zero)   High      A decode job whose recovered LLRs are   ``bsched``
      decodes to the all-zero payload, which              all zero completes as not found         ``test_read_errors_and_all_zero``;
      passes CRC24C.                                      without an engine.                      ``top_blank``
====  ========================================  ========  ======================================  ==================================
