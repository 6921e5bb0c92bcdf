.. ---------------------------------------------------------------------------
.. design_review.rst : faults found in the plan and their tests
.. ---------------------------------------------------------------------------

==========================
Temagami-FEC design review
==========================

1. Scope
========

The plan was reviewed by working concrete cases through it: requests that meet on one
state, full queues, and errors and resets in the middle of an operation. Each fault that
held is listed below with its severity, the fix or the reason for none, and the test or run
that covers it. A test named as planned does not exist yet; section 2 of the verification
document lists it.

2. Findings
===========

The findings are given in the following table. Severity is high for a false or lost result,
medium for a hang or a missed bound, and low for a loss of performance. A covering test is
named as run and test; a test marked planned does not exist yet.

====  ==========================================  ========  ====================================  ===============================
No.   Failing case                                Severity  Fix                                   Covered by
====  ==========================================  ========  ====================================  ===============================
R1    A steady stream of DCI candidates keeps a   Medium    Priority applied once, at commit to   ``bsched``
      PBCH job from ever being committed to an              an engine's next-job buffer; a        ``test_priority_bound``, and
      engine, because PBCH waits for an idle                waiting normal job is committed       the scheduler checker's bound
      engine with no candidate waiting.                     after at most 8 high-priority
                                                            commits.
R5    For N up to 256, two codeword positions of  Medium    The drain takes up to two cycles per  ``ratercv`` ``test_offsets``
      one 16-LLR store row lie in one                       row for N up to 256.                  for N = 32 to 512
      accumulator bank, so a one-cycle drain
      needs two reads of one bank.
R7    A reset with reads outstanding lets a late  High      ``rst_n`` also resets the attached    ``dma``
      read response from before the reset reach             interconnect and memory; every        ``test_reset_mid_traffic``;
      the new job, and an APB access in the                 ``VALID`` and ``READY`` is low in     ``top_reset``
      first cycle after reset is lost.                      reset; ``PREADY`` is low in reset     ``ResetMidTraffic``
                                                            only.
R11   With a 3-cycle sorter the split loop        Low       The sorter is a 2-cycle pipelined     ``sorter`` unit tests;
      takes 5 cycles, and 124 splits exceed the             selection network, so the loop        ``scl_latency``
      SCL latency budget by 124 cycles.                     repeats every 4 cycles.
S1    Two grouped candidates list 0x1234 and      High      The outcome cache stores the          Not built: grouping lands with
      0xFFFF; the DCI carries 0xFFFF. The leader            unfiltered group outcome; every       the BP engine. The rule is in
      reports a DCI for 0xFFFF, which is not in             member's record, the leader's too,    the interface specification,
      its list, and filtering the leader's                  is filtered against its own list.     section 5.3; test planned
      record before the cache write would make
      the follower lose its real DCI.
S2    Firmware polling the phase bit reads a      High      The record is written with the old    ``front_cmd``
      32-byte record after its first beat                   phase, then its first word with the   ``test_results_out_of_order``;
      landed, so new status meets an old                    new phase after the first write's     ``top_decode`` ``PhasePoller``
      payload from the previous wrap.                       response; the interrupt follows the
                                                            second response.
S3    A job whose last LLR burst returns SLVERR   High      A job is offered to an engine only    ``bsched``
      was already committed to an engine with               when its slot is full; a read error   ``test_read_error_during_build``;
      its tables; its slot and reorder entry go             or abort cancels the commit and       ``scl`` ``test_discard_next``;
      to the next job, which the engine then                discards the engine's next table      ``top_read_errors``
      decodes with the wrong tables.                        set before the slot and reorder
                                                            entry are released.
S4    An occasion count of 10 with 9 visible      Medium    ``ERR_OCC_VISIBLE`` on the start      ``front_cmd``
      descriptors hangs the scan, or reads a                descriptor when the count exceeds     ``test_field_checks``;
      stale descriptor from the previous wrap.              the visible descriptors; the rest     ``top_errors`` ``FieldChecks``
                                                            are processed ungrouped.
S5    A blanked PBCH occasion (all LLRs zero)     High      A decode job whose recovered LLRs     ``bsched``
      decodes to the all-zero payload, which                are all zero completes as not found   ``test_read_errors_and_all_zero``;
      passes CRC24C without leading ones or an              without running an engine.            ``top_blank`` ``BlankedPbch``
      RNTI, so a false PBCH is reported.
====  ==========================================  ========  ====================================  ===============================
