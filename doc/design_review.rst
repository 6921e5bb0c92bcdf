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
medium for a hang or a missed bound, and low for a loss of performance.

====  ==========================================  ========  ====================================  ===============================
No.   Failing case                                Severity  Fix                                   Covered by
====  ==========================================  ========  ====================================  ===============================
R1    A steady stream of DCI candidates keeps a   Medium    Priority applied once, at commit to   ``bsched`` unit test of the
      PBCH job from ever being committed to an              an engine's next-job buffer; a        commit bound (planned name
      engine, because PBCH waits for an idle                waiting normal job is committed       ``test_priority_bound``)
      engine with no candidate waiting.                     after at most 8 high-priority
                                                            commits.
R5    For N up to 256, two codeword positions of  Medium    The drain takes up to two cycles per  ``ratercv`` unit tests over
      one 16-LLR store row lie in one             (hang or  row for N up to 256.                  N = 32 to 512
      accumulator bank, so a one-cycle drain      wrong
      needs two reads of one bank.                data)
R7    A reset with reads outstanding lets a late  High      ``rst_n`` also resets the attached    ``dma`` unit reset test;
      read response from before the reset reach             interconnect and memory; every        top-level reset test (planned)
      the new job, and an APB access in the                 ``VALID`` and ``READY`` is low in
      first cycle after reset is lost.                      reset; ``PREADY`` is low in reset
                                                            only.
R11   With a 3-cycle sorter the split loop        Low       The sorter is a 2-cycle pipelined     ``sorter`` unit test; SCL
      takes 5 cycles, and 124 splits exceed the             selection network, so the loop        latency measurement
      SCL latency budget by 124 cycles.                     repeats every 4 cycles.
S1    Two grouped candidates list 0x1234 and      High      The outcome cache stores the          Not built (grouping lands with
      0xFFFF; the DCI carries 0xFFFF. The leader            unfiltered group outcome; every       the BP engine); rule in the
      reports a DCI for 0xFFFF, which is not in             member's record, the leader's too,    interface specification
      its list, and filtering the leader's                  is filtered against its own list.     section 5.3; test planned
      record before the cache write would make
      the follower lose its real DCI.
S2    Firmware polling the phase bit reads a      High      The record is written with the old    ``front`` unit record test;
      32-byte record after its first beat                   phase, then its first word with the   top-level poll test (planned)
      landed, so new status meets an old                    new phase after the first write's
      payload from the previous wrap.                       response; the interrupt follows the
                                                            second response.
S3    A job whose last LLR burst returns SLVERR   High      A job is offered to an engine only    ``bsched`` unit read-error test
      was already committed to an engine with               when its slot is full; a read error
      its tables; its slot and reorder entry go             or abort releases the table set,
      to the next job, which the engine then                the slot and the reorder entry only
      decodes with the wrong tables.                        after the engine side is clean.
S4    An occasion count of 10 with 9 visible      Medium    ``ERR_OCC_VISIBLE`` on the start      ``front`` unit field-check test
      descriptors hangs the scan, or reads a                descriptor when the count exceeds
      stale descriptor from the previous wrap.              the visible descriptors; the rest
                                                            are processed ungrouped.
S5    A blanked PBCH occasion (all LLRs zero)     High      A decode job whose recovered LLRs     ``bsched`` unit all-zero test;
      decodes to the all-zero payload, which                are all zero completes as not found   top-level blank PBCH test
      passes CRC24C without leading ones or an              without running an engine.            (planned)
      RNTI, so a false PBCH is reported.
====  ==========================================  ========  ====================================  ===============================
