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

2. Test plan
============

The planned tests are listed in the following table, with the run that holds each. The
README states which of them pass in the current build.

====  ============================================  ==================  =========================
No.   Test                                          Run                 Checks
====  ============================================  ==================  =========================
T1    SECDED: every single and double error          ``common_*``        Correction and detection
T2    FIFO and RAM wrappers, random traffic          ``common_*``        Data, flags, checker
T3    Sorter: random, ties, saturated, invalid       ``sorter``          L smallest, order, ties
T4    CRC calculator and final check                 ``crc``             py3gpp's CRC
T5    DMA: unaligned, 4 KB, errors, backpressure,    ``dma``             Data, bursts, priority,
      reset in mid-traffic                                               outstanding reads
T6    Registers, field checks, records, abort,       ``front``           Interface sections 3 to 6
      full completion ring, descriptor errors
T7    Rate recovery over N, modes, boundary,         ``ratercv``         Model slot contents
      saturation, linked combining
T8    Store: arbitration, injected errors            ``llr_store``       Data, ECC flags
T9    Code construction over every DCI K and PBCH    ``codecon``         Model tables, ROM vs py3gpp
T10   Scheduler: order, priority bound, slot         ``bsched``          One result per job
      reuse, abort, read errors, all-zero, retry
T11   SCL at L = 1, 2, 4, 8, N = 32 to 512           ``scl``             Survivors after each sort,
                                                                         results, kills
T12   SCL latency, N = 512, K = 164, L = 8           ``scl``             Cycle count
T13   Top level: DCI and PBCH, noise-free and        ``top_*``           Records vs model and
      AWGN, L = 1                                                        py3gpp payloads
T14   Top level: field errors, SLVERR and DECERR,    ``top_*``           Records, drained state
      abort during a burst, full completion ring
T15   Top level: reset in mid-traffic, APB access    ``top_*``           Design review R7
      in the first cycle after reset
T16   Top level: random jobs with backpressure and   ``top_*``           Scoreboard
      random initial datapath state
T17   Formal: completion ordering                    ``formal``          Bounded check, depth 30,
                                                                         rings of 4
T18   Formal: pointer memory no-alias rule           ``formal``          Proof at small L and N
T19   BP engine: every iteration's decisions,        ``bp*``             Model trace and result,
      classes, shifts, scales, watchdog, abort                           iteration time
T20   Occasion scan, groups, outcome cache,          ``front_cmd_occ``   Spec 5.3 reference,
      review cases R2, R6, R12 to R15                                    records
T21   UCI encoder over A, N, modes, errors, abort    ``uci``             Model output image,
                                                                         cycle bound
T22   Error unit: counts, capture, injection         ``err``             Cycle model
T23   Top level: BP, occasions, UCI, store upsets,   ``top_*``           Records vs model,
      occasion target, latency, reset rule                               cycle targets
====  ============================================  ==================  =========================

3. Cover points
===============

The functional cover points are given in the following table.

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
====  ===================================================================================
