# Temagami-FEC

Temagami-FEC is a 5G NR polar codec block for PDCCH blind search, PBCH and UCI.
Firmware places 64-byte descriptors in two rings in memory, and the block
fetches them over its 128-bit AXI4 master, reads the 8-bit channel LLRs,
decodes them with a belief-propagation (BP) fast pass followed by a CRC-aided
successive-cancellation list (SCL) decoder, or encodes UCI, and writes a
32-byte completion record for every descriptor. Registers are on APB4 and one
level interrupt reports records, drained rings and errors. The target is one
491.52 MHz clock on ASAP7.

```
            APB4 ---> tmg_regs <------------------------------------------+
                         |                                                 |
 AXI4 <--> tmg_dma <--> tmg_cmd (rings, checks, occasion scan, groups,     |
             ^   ^         |     outcome cache, reorder, records)          |
             |   |         v                                               |
             |   |    tmg_bsched (slots, BP first, SCL queues, watchdogs)  |
             |   |     |            |              |            |          |
             |   +-- tmg_ratercv    |              |            |      tmg_err
             |          |           v              v            v          |
             |          +--> tmg_llr_store ---> tmg_bp     2 x tmg_scl ----+
             |               (SECDED slots)        ^      (SCL0, SCL1, each
             |                                     |      with tmg_sorter,
             |                                     |       tmg_crc_*)
             |                 tmg_codecon --------+-----------+
             +------------ tmg_uci_enc <-----------+
```

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptors, records, ordering), `architecture.rst` (number formats and the
bit-exact algorithms, BP included), `units.rst` (unit ports),
`design_review.rst` and `verification.rst`. The register header for firmware
is `sw/tmg_regs.h`.

## Features

Every unit of the specification is built and runs at the top level. The units are
listed below.

| Unit | What works |
|---|---|
| Register file (`rtl/regs`) | APB4 slave with zero wait states, `PSTRB`, `PSLVERR`, ring registers, SCL engine enables that never hold two zeros, BP thresholds, BP list-mode amplitude, seed and gate, the adaptive mode's target magnitude `QUANT_M`, watchdog limits, error-unit registers, W1C interrupt status and enables |
| Command processor (`rtl/cmd`) | Descriptor fetch for both rings, all field checks (`BP_LIST` above 0 needs a list of four or more), occasion scan of up to 48 descriptors into a group table matched in parallel, decode groups with the union of RNTIs, roles bound at admission, outcome cache (SECDED, stored flags so that a follower reads only its own leader's outcome, CRC recheck of every follower match), per-member RNTI filtering, `BP_EXTRA` and `Q_SHIFT` in records and the cache, `QUANT` on the job and in the group key, reorder buffers of 16 and 4 entries, a normal-ring job slot so that a UCI job waiting for the encoder never holds high-priority jobs, two-step record writes to a ring base that the completion writer holds, abort and drain, descriptor and scan reads that stop at the access phase of an abort, disable or set-up and at `HALTED`, a scan paused by a disable, no scan for an occasion start fetched before a set-up, no drain after a completion-write error |
| DMA engine (`rtl/dma`) | AXI4 master, 8 reads in flight, bursts of at most 16 beats split at 4 KB, realignment, four read and two write clients, `SLVERR` and `DECERR` per request, descriptor reads withdrawn when their ring stops before they are offered on AR |
| Scheduler (`rtl/bsched`) | 8 store slots, BP first for jobs with `BP_EN`, misses to the SCL queue of their ring, two SCL engines on the shared SCL queues (an idle engine first, then the earlier start, then SCL0), BP-off jobs committed at dispatch, SCL table builds first and oldest first, then BP builds, BP list-mode fields with a reload error resumed at its attempt, `QUANT` to rate recovery and the shift kept with each job, commit-once priority with the 8-commit bound counted over both SCL engines, a watchdog per SCL engine with one retry on either engine, retry after an uncorrectable load, empty slots completed without a decode, results taken in turn, abort |
| Rate recovery (`rtl/ratercv`) | Puncturing, shortening and repetition, 6-bit saturating sums, linked combining, sub-block de-interleaving drain, count of nonzero received LLRs that marks a slot with fewer than K as empty, adaptive mode (`QUANT`: bytes to +-127 and 10-bit sums saturated at +-511 in the same order, magnitude sum per received position, shift s from -2 to +4 chosen by exact comparisons before the drain, gain 2^-s with symmetric rounding at the drain, empty count on the final LLRs) |
| Channel LLR store (`rtl/llr_store`) | 8 slots in a `fakeram_256x128`, SECDED (104, 96) per row, the drain and three loaders (BP, SCL0, SCL1) served round robin, injection of one or two bit flips |
| Code construction (`rtl/codecon`) | Frozen set with rate-matching pre-freezing, DL input-bit interleaver, CRC columns, UCI tables to N = 1,024 with PC positions, tables for BP, SCL0, SCL1 and the UCI encoder, SCL builds first, then BP, then UCI, with a UCI request aged by two BP or four SCL builds taken ahead of them, so it waits for at most seven builds |
| BP engine (`rtl/bp`) | 128 folded scaled min-sum elements, 7-bit messages, round-trip schedule at 2n(ceil(N/256) + 3) cycles an iteration, input shift with symmetric rounding, G-matrix, CRC and flip checker beside the next iteration, a CRC pass counted only for a word that also passed the G-matrix test or is unchanged from the previous iteration and never for the all-zero PBCH word, termination classes, final CRC check, watchdog, list mode (up to three extra attempts on the reloaded slot with a seeded perturbation that leaves punctured and shortened positions alone, started only after an ending that the gate allows) |
| SCL engines (`rtl/scl`, two instances) | List sizes 1 to 8, 64 PEs per path, pointer memory, Rate-0, Rate-1, repetition and SPC leaves, distributed-CRC dead marks (a killed path keeps its slot and its place in the sorts, so every CRC bit is a test, and the job ends when no path is alive), final CRC recheck, reported metric with the normalizations added back |
| Sorter, CRC (`rtl/sorter`, `rtl/crc`) | 2-cycle 16-to-8 selection network; CRC24C, CRC11 and CRC6 with each remainder bit a flat XOR under masks picked by the beat length, per-path tracker with the dead marks, final check |
| UCI encoder (`rtl/uci`) | CRC attach, segmentation with the filler bit, PC bits, polar transform to N = 1,024, sub-block interleaver, bit selection, triangular channel interleaver, 16-byte aligned output with strobes, watchdog, a stop that finishes every burst already requested, a request waiting for the bus included |
| Error unit (`rtl/err`) | Saturating counts of corrected and uncorrectable errors, CRC recheck mismatches and watchdog expiries of both SCL engines, first-error capture with the loading engine, injection into the store or the outcome cache |

## Running the tests

The test command, as CI runs it, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (the model's
self-checks and the register header against the specification and the shared
definitions, beside every unit and top-level test run of `dv/runs/` not tagged
`long`), `make elab` (the synthesis tool's lint), `make mutants-ci` (every
mutant of the table), `make bler-short`, `make bp-target-short`,
`make bp-list-short`, `make quant-short`, `make formal`, `make far-short` and `make coverage` (line and
branch coverage of the unit runs and three top-level runs, and the cover points of
the top-level runs of `make test`). The steps run side by side where they can. Each
mutant starts once its own run has passed in `make test`, and the coverage runs start
beside `make test`, while the cover points wait for its end. A test run that carries a known-issue reason in its run file counts as known
only when every test of it is reported and each failed test failed with the
miss that the run file names (`known_miss`); any other failure of such a run,
a time-out or a crash fails `make test` as for any other run
(`dv/runs/README.rst`). `make bp-list-short` is on the
known-issue list of `make ci`: it runs and prints its figures, and a miss of only the list
mode's share of DCIs handed to SCL or its iteration count, which the known issues list, is reported as known
instead of failing the run; any other failure of it fails the run. Each step's log and wall time are kept
in `build/ci/`. `make test-long` runs the runs tagged `long`, and `make help`
lists the other targets. The simulator, synthesis, layout and equivalence
tools are called only from `tools/`; `tools/README.rst` gives their versions
and the tool that runs each step. `.ci/run` installs the Python packages and
runs `make ci`.

## Release

This build is release 1.5.2, release 1.5 with the fixes below. Release 1.1
added the false-report rules and release 1.2 the second SCL engine for
carrier aggregation. Release 1.3 replaces the list capacity of release 1.1 with dead marks: a path killed
by a distributed-CRC check keeps its slot and competes in every sort by
metric, only an alive path is chosen, and a job ends as not found when no
path in the list is alive. With them the BLER target is met. It also bounds
the wait of a UCI table build, keeps queued UCI jobs from holding
high-priority candidates, and registers the SCL engine's `next_free`. Release
1.4 adds the noise-aided BP list mode: a BP pass that misses is followed by
up to `BP_LIST` (0 to 3) further BP attempts on the same slot with a seeded
perturbation of the channel LLRs, each started only when the ending of the
previous attempt passes a gate, before the job goes to SCL. The mode improves
what BP alone decodes and does not shorten an occasion, so firmware sets it
per job. Release 1.4 also stops BP from reporting the all-zero PBCH word.

Release 1.5 adds LLR quantization adapted to the SNR estimate. With the
descriptor bit `QUANT`, rate recovery keeps the job's LLR bytes at up to
+-127 in 10-bit sums, estimates the mean magnitude per received position
from the bytes themselves, and applies a power-of-two gain from 4 to 1/16 to
the sums, so that a demapper writing 8 or 16 bytes a nat no longer has its
strong LLRs clipped at 31. The record reports the shift in `Q_SHIFT`, and
`QUANT` 0 keeps the rule of the earlier releases bit for bit. The register
`QUANT_M` holds the target magnitude, with a reset value of 4 chosen on the
bit-exact model. Release 1.5 also judges the false reports seen by the Poisson
bound of their allowance, ends the command processor's timing failure at its
completion writer, examines its branch coverage, reaches SCL jobs that end
with several alive paths and UCI requests aged by SCL builds at the top
level, and brings CI closer to its half hour.

The fixes of this build mend faults of release 1.5 and add no feature. A UCI job
stopped by an abort, its watchdog or a write error while a burst request
waited for the bus no longer hangs the write channel. Descriptor and scan
reads that the block had prepared but not offered on AR are withdrawn when
their ring is aborted, disabled or set up, or halted by a completion-write
error, and a ring aborted after such an error never drains. A disable
pauses an occasion scan until the ring is enabled again, and an occasion
start fetched before a ring set-up starts no scan of slots that firmware may
have reused. Four bound checkers that stopped legal runs (a one-cycle reset
after every SCL path died, a leaf fold of an ended SCL job meeting the next
start, `WDOG_SCL` lowered below the age of a running SCL job, a withdrawal by
the normal ring's descriptor client on the coverage simulator) state the
rule that holds, and the interface's bound on payload reads after an abort
gives the second burst of a read split at a 4 KB line. The port budgets of the unit layouts now add up to the
cycle, and `make pnr-top-check` times the paths between units on the routed
units' timing models. The scheduler's abort inputs reach a result ready
through fewer gates, and the DMA engine is laid out at 25 % utilization, so
every unit layout and the check of the paths between them pass. A
known-issue run counts as known only when it fails by the miss that it
names.

Every unit of the specification is built and runs at the top level, and the
sign-off table below gives each check of the release and each target of the
specification with its figure from this build and the make target that
measured it. Targets are the specification's. The known issues at the end
list what is missed or not done, among them the list mode's target of 30 %
fewer DCIs handed to SCL, the 150 ps margin of the whole top at the layout
estimate and CI's half hour under load. None of them is a
known data corruption or hang.

## Results

### Sign-off

The checks and targets are given in the following table.

| Check or target | Required | This build | Make target |
|---|---|---|---|
| Lint, Verilator `-Wall` and slang on the top | no warning | pass | `make lint` |
| Elaboration by the synthesis tool's lint | no latch, loop, undriven or multiply driven net | pass | `make elab` |
| Test runs, register header test and model self-checks | all pass | 129 runs with 695 tests, 707 model self-checks and 39 header checks; all pass but the known-issue runs `top_uci_wait_r30`, `top_uci_regime` and `top_uci_aging_steady`, each failing only by the miss that it names (last full run below) | `make test` |
| Line and branch coverage, every unit run and `top_random_s1`, `top_occasion`, `top_uci`, `top_ring_stop`, `top_stop_withdraw` | 90 % each, every unit on its own, exclusions with reasons | 99.6 % of lines (5,520 of 5,540) and 99.2 % of branches (2,274 of 2,291), 76 lines and 13 branches excluded; the lowest unit is `crc` at 93.1 % of lines and 96.4 % of branches, and `cmd` is at 100 % of lines and 99.5 % of branches | `make coverage` |
| Cover points C1 to C28 and C40 to C48 over every top-level run of `make test` | every bin hit or excluded with a reason | 232 of 232 bins hit, 4 excluded with reasons (the known-issue runs left out) | `make coverage` |
| Formal proofs (table below) | every task passes, none bounded | every task passes in the last full run (below), each within its 3,600 s task limit | `make formal` |
| Mutants of the table (deliberate test bugs on copies) | killed, at most two waived | 87 rows: 77 killed, m12, m53, m57, m64, m73, m78, m79 and m82 proved equivalent, m11 and m22 waived. m84 to m96 were drawn on the lines that this build changed in the command processor, DMA engine, register file, UCI encoder and scheduler, and m28 left the table because its line is gone | `make mutants-ci` (the table's statuses by `make mutants`) |
| Synthesis of the whole top with both SCL engines, ASAP7 slow corner, 2,034 ps | no negative slack in any group | passes: +2.6 ps at the layout estimate, +86.2 ps between registers; 1,681,624 cells | `make synth` |
| Layout of every unit at WC and BC (table below) | routed, no router violation, no negative setup or hold slack | passes: 11 of 11 units, worst setup +29.66 ps at WC (`tmg_bsched`), worst hold +3.68 ps at BC (`tmg_err`) | `make pnr` |
| Equivalence of each routed netlist to its RTL | proved | 11 of 11 routed units proved | `make pnr` |
| Paths between the routed units on their timing models, WC and BC | no negative setup or hold slack | passes: setup +25.36 ps and hold +81.85 ps at WC, setup +540.83 ps and hold +33.09 ps at BC, no untimed endpoint | `make pnr-top-check` |
| Synthesized top from x: control outputs known after reset, then two DCIs and a PBCH | passes | passes (2 tests, 385 s, netlist of this build's `make synth`) | `make gate` |
| CA-SCL L = 8 gap to the float list-8 decoder at BLER 1e-2, DCI K = 64, E = 216, 4,000 codewords a point, bit-exact model | at most 0.25 dB | 0.05 dB | `make bler` |
| Same, E = 864 | at most 0.25 dB | 0.04 dB | `make bler` |
| SCL latency, N = 512, K = 164, L = 8, BP off, from the last LLR row written to the store to the SCL result, top level | at most 1,200 cycles | 921 cycles | `make scl-latency` |
| Same, SCL unit run from the job offer | at most 1,200 cycles | 916 cycles | `make scl-latency` |
| Same, at the top level on each SCL engine while the other engine loads and a BP and a UCI build wait, the full contention of review R24 reached in each of 12 trials an engine | at most 1,200 cycles | 954 cycles on SCL0, 955 on SCL1 | `make scl-latency` |
| 48-candidate occasion, levels 1 to 16, two DCI sizes, two DCIs present, BP on, L = 8, worst of three seeds | at most 61,440 cycles | 37,064 ungrouped, 27,620 with overlapping search spaces (release 1.4; seed 1 on this build in `make test`: 35,750 and 27,622) | `make occasion` |
| Carrier aggregation: two such occasions of two cells back to back, BP on for the first and off for the second, 96 records, worst of three seeds | at most 61,440 cycles | 43,392 (release 1.4; seed 1 on this build: 43,418) | `make occasion-ca` |
| Same 48-candidate occasion with `BP_LIST` 3 on every candidate and the reset list-mode registers, worst of three seeds | at most 61,440 cycles | 45,103 ungrouped, 33,259 with overlapping search spaces (release 1.4; seed 1 on this build: 44,578 and 32,982) | `make occasion` |
| Same carrier-aggregation load with `BP_LIST` 3 on the first cell, worst of three seeds | at most 61,440 cycles | 48,539 (release 1.4; seed 1 on this build: 48,565) | `make occasion-ca` |
| Same 48-candidate occasion with `QUANT` 1 on every candidate, worst of three seeds | at most 61,440 cycles | 38,206 ungrouped, 25,887 with overlapping search spaces | `make occasion` |
| Same carrier-aggregation load with `QUANT` 1 on every candidate, worst of three seeds | at most 61,440 cycles | 43,530 | `make occasion-ca` |
| BP share of transmitted DCIs resolved at the SCL BLER 1e-3 point, K = 64, E = 216 (-0.20 dB), mean iterations of those resolved | at least 80 %, at most 8 | 92.3 %, 4.91 | `make bp-target` |
| Same, E = 864 (-6.62 dB) | at least 80 %, at most 8 | 82.1 %, 6.91 | `make bp-target` |
| False reports of noise-only DCI candidates, K = 64, four RNTIs, L = 8, BP with the reset registers, E = 108, 216 and 864, two noise sources, 20,000 candidates each, TERM CRC and both: SCL's upper estimate a candidate | at most L R 2^-24 = 1.9e-6 | 1.907e-6 at every point | `make far` |
| Same, BP's upper estimate a candidate | at most 2^-22 = 2.4e-7 | at most 2.5e-8 | `make far` |
| Same, false reports seen | within the 99 % Poisson bound of the count that the allowance gives for the candidates | SCL 1 of 120,000 with each termination mode (AWGN at E = 864; 0.23 expected, bound 2), BP 0 (0.03 expected, bound 1) | `make far` |
| BP list mode, `BP_LIST` = 3 at the reset registers, DCI K = 64, four RNTIs, at the model's SCL BLER 1e-2 point, 20,000 DCIs: fewer DCIs handed to SCL than the single pass, E = 216 (-0.85 dB) | at least 30 % | 10.8 % (22.39 % to 19.98 %), missed (known issues) | `make bp-list` |
| Same, E = 864 (-7.28 dB) | at least 30 % | 3.2 % (41.50 % to 40.17 %), missed (known issues) | `make bp-list` |
| Same, mean BP iterations of a resolved DCI over every attempt, E = 216 and 864 | at most 8 | 6.48 and 8.55 (single pass 5.84 and 8.06), missed at E = 864 (known issues) | `make bp-list` |
| Same, mean extra attempts of a noise-only candidate, E = 108, 216 and 864, 20,000 each | at most 0.25 | 0.142, 0.005 and 0.000 | `make bp-list` |
| False reports with the BP list mode (`BP_LIST` = 3, reset registers) and SCL with L = 4 and L = 8, same candidates as above: BP's upper estimate a candidate | at most L R 2^-27 (1.2e-7 at L = 4) | at most 4.4e-8 (E = 108, uniform bytes, 0.63 extra attempts), 9.4e-9 for AWGN | `make far` |
| Same, false reports seen | within the 99 % Poisson bound, as above | BP 0 of 120,000 with each termination mode at L = 4 and L = 8 (bound 1); SCL 1 at L = 4 (0.11 expected, bound 1) and 1 at L = 8 (bound 2), the AWGN candidate at E = 864 that the single pass also reports | `make far` |
| Adaptive quantization (`QUANT` 1, `QUANT_M` 4), DCI K = 64, four RNTIs, L = 8, 4,000 codewords a point, demapper bytes round(c L) saturated to 127: gap to the float list-8 decoder at BLER 1e-2 at E = 216 for c = 4, 8 and 16 | at most 0.25 dB | +0.05, +0.05 and +0.03 dB (mode 0 on the same codewords: +0.02, +0.05 and +0.42 dB) | `make quant` |
| Same, E = 864 | at most 0.25 dB | +0.05, +0.09 and +0.07 dB (mode 0: +0.05, +0.06 and +0.19 dB) | `make quant` |
| Same mode, c = 16: BP share of transmitted DCIs resolved at the adaptive mode's SCL BLER 1e-3 point, and mean iterations of those resolved, E = 216 (-0.16 dB), 20,000 DCIs | at least 80 %, at most 8 | 90.5 %, 5.14 (mode 0: 81.5 %, 5.68) | `make quant` |
| Same, E = 864 (-6.62 dB) | at least 80 %, at most 8 | 82.8 %, 7.00 (mode 0: 49.2 %, 8.71) | `make quant` |
| False reports with `QUANT` 1 at c = 16, candidates as above, single pass and list mode: SCL's estimate, BP's estimate | L R 2^-24; 2^-22 (L R 2^-27 in the list mode) | 1.907e-6 at every point; at most 4.7e-9 (6.2e-9 in the list mode) | `make far` |
| Same, false reports seen | within the 99 % Poisson bound | SCL 1 of 120,000 with each termination mode and at L = 8 in the list mode (bound 2), none at L = 4 (bound 1); BP none | `make far` |
| Slots without a codeword, PBCH and single-RNTI DCI at E = 108, 216 and 864, weak (K or more small nonzero LLRs) or AWGN far below the operating point, BP_SHIFT 0 to 2, BP single pass and list mode, SCL with L = 4 and 8, 100 slots at each of 3,420 points: reports | none | none (also none at the top level in `top_false_list`) | `make far-weak` |
| Same slots with `QUANT` 1 at c = 16 | none | none at 3,420 points | `make far-weak` |

The BLER, BP and false-report figures were measured on the bit-exact model
with the rules of this build. The adaptive mode leaves mode 0 of the model
unchanged, so the mode-0 figures of `make bler`, `make bp-target`,
`make bp-list` and `make far-weak` are those of release 1.4, and this build
ran their short forms in CI; `make far` and the adaptive-mode figures of
`make quant`, `make far` and `make far-weak` were measured on this build. SCL's BLER 1e-3 point moved down by 0.66 dB at
E = 216 and 1.05 dB at E = 864 with the dead marks (`make bp-target`, against
release 1.2's points), and the BP target was measured again there. The noise
of the false-report run is set at those points, and at E = 108 at +3.80 dB,
the SCL BLER 1e-3 point of a model sweep of 30,000 codewords a point that no
make target runs.

The false-report estimate runs the same decoders that report and counts each
CRC bit once. BP's estimate is the number of distinct words whose CRC BP
tested, times R 2^-24. For SCL, each (path, RNTI) pair is charged 2^-b when
it enters the list, where b is the number of parity bits still ahead of it.
Every path of the list counts, dead or alive, because the sort never looks at
the marks, and pairs that later leave the list are not credited back. The
estimate is an upper one because the list only grows, so every path of the
final list took the place of one charged entry, and such a path is alive
with an RNTI only if its word, chosen without the CRC, passes all 24 parity
bits, with probability 2^-24. The list of these codes is full before the
first parity bit, so the estimate is L R 2^-24 exactly. The (word, RNTI) pairs at the last CRC leaf, times 2^-m for that
leaf's m bits, are reported beside it, and the run fails if that figure is
more than three standard errors above L R 2^-24. Both estimates take each
parity bit of a noise word to pass with probability one half.

### Further figures

The figures below are bounds of the specification or measurements without a
target.

| Figure | Bound | Measured | Make target |
|---|---|---|---|
| BP iteration time, N = 32 to 512 | 2n(ceil(N/256) + 3) cycles | 40, 48, 56, 64 and 90 cycles, each at its bound | `make test SELECT=bp_core` |
| UCI encode, A = 1,706, N = 1,024, two code blocks, unit run without bus stall | 600 cycles (E = 8,192), 900 (E = 16,383) | 534 and 821 cycles | `make test SELECT=uci` |
| Same at the top level, between the payload read and the record address | as above | at most 555 and 842 cycles | `make test SELECT=top_uci_limits` |
| UCI job aborted in its output writes, bus that takes every beat at once: last payload read address and last output write address after the abort's access phase, 125 aborts, no burst split at a 4 KB line | 5 and 9 cycles (7 for the second burst of a payload read split at a 4 KB line, not measured by a run) | 5 and 4 cycles | `make test SELECT=top_uci_stop` |
| BP list mode on PBCH, E = 864, at its SCL BLER 1e-2 point (-7.87 dB), 20,000 frames: handed to SCL, single pass and list mode; mean iterations of a resolved frame | none | 40.95 % and 39.35 %; 8.37 | `make bp-list` |
| Code construction, N = 512, K = 164 | at most 100 cycles | 56 cycles | `make test SELECT=codecon_budget` |
| Adaptive quantization near BLER 1e-2, gaps to the float list-8 decoder (mode 0 in parentheses): E = 108 at c = 2, 4, 8 and 16; c = 2 at E = 216 and 864; linked pairs of E = 864 at c = 4 and 16 | none | +0.02, +0.02, +0.03, +0.03 dB (-0.00, -0.01, +0.24, none below 4.0 dB); +0.04 and +0.17 dB (the same); +0.10 and +0.05 dB (+0.10, +0.21) | `make quant` |
| Same, shift s of the jobs at the point nearest the float crossing | none | E = 216: about 71 % and 29 % on two neighbouring shifts at every c; E = 864: one shift a scale (-1, 0, +1, +2 at c = 2, 4, 8, 16); E = 108, c = 16: 64 % at +4, the only point at an end of the range | `make quant` |
| Rate recovery, cycles from the last LLR beat to the first drain row | none | 11 (N = 256 and 512) and 12 (N = 32 and 128) in both modes; every job one cycle longer than in release 1.4 (a gain stage in the drain) | `make test SELECT=ratercv` |
| Records of descriptors that fail a field check, memory at its shortest latency: cycles a record on the normal ring, the high-priority ring and both together | none | 23, 23 and 23 (31 on the normal ring with write responses 4 cycles later) | `make test SELECT=top_ring_rate` |
| UCI jobs in a train on the normal ring, cycles a job, A = 12, E = 44 and A = 200, E = 600 | none | 73 and 161 | `make test SELECT=top_ring_rate` |
| Noise-only DCI candidates as in the sign-off table: BP iterations a candidate | none | 9.3 to 10.3 | `make far` |
| Same, words whose CRC BP tested a candidate, TERM CRC / both | none | at most 0.105 / 0.003 | `make far` |
| Same, SCL (word, RNTI) pairs at the final check a candidate, E = 216 and 864 (none reached it at E = 108) | none | 0.113 to 0.135 | `make far` |
| Carrier-aggregation load, share of the occasion with all eight store slots held, seeds 1 to 3 | none | 82.7, 85.4 and 85.1 % | `make occasion-ca` |
| Same load with SCL1 disabled | none | 51,610 cycles, slots full 91.1 % (release 1.2, not run on this build) | `make occasion-ca` |
| Same load with BP on for both cells | none | 76,472 cycles, slots full 91.6 % (release 1.2, not run on this build) | `make occasion-ca` |
| More than 65,536 records, SEQ wraps | passes | passed on release 1.0 (66,236 records, 3,250 s), not run on this build | `make test-long` (`top_seq_wrap`) |

### Formal proofs

The properties and their methods are given in the following table. Each is
also a concurrent assertion in its unit's bound checker, which runs in every
simulation, except the engine release bound of the scheduler and the
fetch's order and count properties, which need the read client's count of
held requests.

| Property | Size | Method | Result |
|---|---|---|---|
| SCL pointer memory: no live path reads a block rewritten after its pointer was set | 4 paths, 3 stages | k-induction, depth 8 | proved |
| Completion order at the reorder buffers, the high-priority admission and the completion writer, with the fetch, checks, scan and cache as free inputs: consecutive sequence numbers per ring, one record per dispatched entry once its outcome is in, each record with its own entry's tag, status and fields (result, ABORTED, check status, a follower's copied outcome with its `Q_SHIFT`, member filter), phase write after the body | reorder buffers 2 + 2, 4 + 2 and the shipped 16 + 4 | k-induction, depth 2; covers reach follower, aborted, filtered and out-of-order records | proved |
| Descriptor fetch with a read client that withdraws unoffered requests at a stop (normal-ring build, no occasion holds): requests in ring order from CI below PI, completions with consecutive indices from CI across withdrawals, re-enables and set-ups, tracker level and reorder reservations equal to the reads still owed, nothing raised while stopped | trackers of 2, 4 and 16, rings of 2 to 6 slots (2 to 18 with 16) | k-induction, depth 4 (depth 2 with 16); cover reaches withdrawals of one and two requests and their re-read | proved |
| Sorter: first stage and output valid | 16 lanes, 10-bit metrics | k-induction, depth 1 | proved |
| Sorter keeps the L smallest valid lanes by (metric, lane), in order | 4 lanes, 10-bit metrics, L up to 8 | k-induction, depth 1 | proved |
| Scheduler with BP and two SCL engines: one result per job, nothing lost, a slot released only after its result, each engine's watchdog in the first cycle that reaches its limit as it stands (`WDOG_SCL` free from 0 to 3 in every cycle), each engine released within its bound, results taken in turn, the engine choice rule with `SCL_EN` free, a record's `BP_EXTRA` equal to that of the BP result that resolved or missed its job, BP offered its job's `BP_LIST` and a retried pass resumed at the attempt whose reload failed, rate recovery offered its job's `QUANT`, and a record's `Q_SHIFT` that of its job's last rate recovery when `OK` or `NOT_FOUND` and 0 otherwise | 2 slots and 3 slots | k-induction, depth 16 | proved |

The bounded check of the whole command processor from descriptor memory
(`cmd_order`, rings of 4, depth 28) is kept, run by name only, and is not a
proof. The time of `make formal` is given with the last full run below.

### Synthesis

The whole top with both SCL engines was synthesized by `make synth` at the
ASAP7 slow corner (SS, 0.63 V, 100 C) on this build: 1,681,624 cells and
238,291.6 um2, with the paths built 10 % long (`SYNTH_LATE_DERATE`,
`tools/README.rst`). It passes: the worst slack between registers at ideal
clocks is +86.2 ps, and at the layout estimate +2.6 ps. The slack between
registers was +68.5, +50.5 and +38.8 ps in three earlier syntheses of this
build, before the scheduler's and the command processor's last changes. The
synthesis reports give no hierarchy, so cells and area per unit are those of
the unit layouts below.
The estimate is reported for the top and for each module that the synthesis
kept whole, with paths to and from a kept module's ports at its own budgets.
The five worst paths at the estimate are listed in the following table.

| Path | Slack at the estimate (ps) |
|---|---|
| `request_count_reg[3]` to the output `ld_req_row[3]` of the kept module `tmg_scl` (store load request) | +2.6 |
| `g_lane[0].u_pe.g_reg` to `g_lane[5].u_leaf.absolute_reg[119]` of `tmg_scl` (PE to leaf) | +3.6 |
| `u_scl1.g_lane[0].u_pe.g_reg` to `u_scl1.g_lane[1].u_leaf.absolute_reg[94]` in `tmg_top` | +5.1 |
| `crc_reg[20]` to the output `out_crc[3]` of the kept module `tmg_crc_calc` | +8.9 |
| `u_final.pair_reg[19]` to `u_final.rnti_index_reg[0]` of `tmg_scl` (final selection) | +9.0 |

### Layout

Each unit is synthesized and laid out alone from one configuration
(`syn/config.mk`, with the unit table `syn/units.mk`) and one SDC
(`syn/tmg.sdc`), at 491.52 MHz with separate minimum and maximum delays on
every port. Between units a port has 800 ps of input and 1,194 ps of output
budget, which add up to the cycle less the setup uncertainty, and an input
minimum of 30 ps, the hold to which every unit output is held. A path from a
unit input to a unit output gets 300 ps inside its unit. Units up to 40,000
cells are laid out whole. The BP and SCL engines are laid out at reduced
sizes from the same RTL (the shared definitions' `TMG_BP_PES`,
`TMG_LIST_MAX` and `TMG_LOG2N_MAX_DEC`), and the command processor with
reduced reorder buffers and group table and the full 48-entry outcome cache
on its macro. The two SCL engines are one module, laid out once. The UCI
encoder has no size parameter and is laid out whole. Each layout also
writes a timing model of the routed unit at WC and BC, and
`make pnr-top-check` times the top's logic between the units on those
models (section of the Makefile and `syn/top_check.tcl`). The DMA engine is
laid out at 25 % utilization, because at 30 to 45 % the router left
spacing faults on M4.

The rows below come from one `make pnr` of all eleven units on this build,
with the synthesis at a late derate of 1.10 (slack in ps, area without fill
and tap cells). The command processor changed after that run, so its row is
from `make pnr PNR_TOP=tmg_cmd` on the final RTL, after which
`make pnr-top-check` ran again on all eleven layouts. The command
processor's proof treats an x of its RTL as any value, as `tools/README.rst`
describes.

| Unit | Build | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Router violations | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `tmg_regs` | whole | 2,831 | 324.4 | 483.98 | 17.02 | 540.94 | 10.51 | 0 | 0 | proved |
| `tmg_err` | whole | 1,134 | 135.9 | 110.47 | 8.00 | 209.54 | 3.68 | 0 | 0 | proved |
| `tmg_llr_store` | whole | 3,007 | 1,739.9 | 74.56 | 47.46 | 192.94 | 15.77 | 0 | 0 | proved |
| `tmg_dma` | whole, 25 % utilization | 27,287 | 4,011.6 | 224.59 | 48.35 | 263.39 | 12.32 | 0 | 0 | proved |
| `tmg_ratercv` | whole | 40,638 | 5,636.1 | 146.16 | 36.57 | 320.87 | 9.83 | 0 | 0 | proved |
| `tmg_uci_enc` | whole | 82,926 | 11,255.3 | 121.65 | 36.86 | 322.60 | 10.15 | 0 | 0 | proved |
| `tmg_bsched` | whole | 15,080 | 1,880.6 | 29.66 | 38.52 | 169.52 | 15.95 | 0 | 0 | proved |
| `tmg_codecon` | whole | 28,891 | 3,555.6 | 99.91 | 46.61 | 205.48 | 15.19 | 0 | 0 | proved |
| `tmg_cmd` | reorder buffers 4 and 2, group table 4, 2 scan reads | 46,345 | 7,885.4 | 53.63 | 49.99 | 183.82 | 9.67 | 0 | 0 | proved (x as any value) |
| `tmg_bp` | 32 elements, N up to 128 | 143,615 | 19,742.6 | 134.08 | 36.20 | 352.43 | 9.97 | 0 | 0 | proved |
| `tmg_scl` | L up to 2, N up to 128 (sorter and CRC units inside) | 183,496 | 24,224.1 | 186.73 | 43.57 | 415.72 | 11.43 | 0 | 0 | proved |

The check of the paths between units passes at both corners. Its worst
setup path at WC is `rst_n` into both SCL engines (+25.36 ps), ahead of
`rst_n` into the BP engine (+35.58 ps) and the BP engine's `ld_req_ready`
(+189.65 ps). Its worst hold is +33.09 ps at BC.

The command processor at its full size was also laid out whole in release
1.0 (96,209 cells after synthesis, 111,329 routed): setup +149.62 ps and hold
+51.10 ps at WC, setup +647.80 ps and hold +14.06 ps at BC, no router
violation, proved equal to its RTL
(`make pnr PNR_TOP=tmg_cmd UNIT_PARAMETERS_tmg_cmd=`).

### Last full run

The last `.ci/run` on a clean clone of this build ran on the 8-core machine
with no other work beside it. After it only README.md changed. The steps are
given below.

| Step | Result | Wall time (s) |
|---|---|---|
| `make lint` | pass | 1,184 |
| `make elab` | pass | 28 |
| `make test`: 129 runs, 695 tests, 707 model self-checks, 39 header checks | pass; `top_uci_wait_r30`, `top_uci_regime` and `top_uci_aging_steady` failed only by the misses that they name | 1,696 |
| `make mutants-ci`: 87 rows, 77 killed, 10 equivalent or waived | pass | 1,752 |
| `make bler-short`: gaps of 0.06 dB (E = 216) and 0.15 dB (E = 864) at 1,000 codewords a point | pass | 533 |
| `make bp-target-short`: 91.3 % and 81.2 % resolved, 5.02 and 6.92 iterations | pass | 346 |
| `make bp-list-short` | known issue: the SCL share or the iteration count missed, every other target met | 345 |
| `make quant-short` | pass | 1,092 |
| `make far-short` | pass | 281 |
| `make formal`: every task | pass | 1,822 |
| `make coverage`: lines 99.6 %, branches 99.2 %, 232 of 232 cover-point bins | pass | 1,770 |
| `make ci` | pass | 1,822 |

## Reference code

py3gpp 0.6.0 supplies the reliability sequence, the input-bit and sub-block
interleaver patterns, the CRC polynomials, polar encoding and repetition rate
matching. The project's own reference code in `dv/model/tmg_model/` fills its
gaps, written from TS 38.212 and checked against py3gpp wherever both have the
step: puncturing and shortening with the E-dependent frozen set, PC bits, the
UCI channel interleaver and segmentation, and the floating-point CA-SCL list
decoder that the BLER target compares against (py3gpp's decoder is plain SC
and ignores the list size).

## Known issues

Each line is a missed target, a weakness found by review or by a test, or a
check that was not done, with its reason. None is a known data corruption or
hang.

- The whole top misses the 150 ps margin that the review asked at the layout
  estimate (review R43). `make synth` passes with +2.6 ps at the estimate and
  +68.5 ps between registers on this build (+3.0 and +8.9 ps on release
  1.5). The SCL paths that held the estimate were restructured over two
  attempts (+2.4 ps, then +3.1 ps at the estimate), and the worst paths now
  end at the ports of kept modules (`tmg_scl`, `tmg_crc_calc`) or at the
  outcome cache macro. The synthesis times a kept module alone and gives
  its output ports a budget of about 200 to 225 ps after the edge, so a port
  driven straight from a register reaches at most about +100 ps; the margin
  needs the receiving units to register those ports first, or other
  synthesis settings, and was not reached in this build. Syntheses of nearly
  equal RTL differed by up to 150 ps. The routed unit layouts are the
  sign-off (see the layout misses below).
- `make ci` took 1,822 s on 8 cores in the last full run of this build,
  22 s over the half hour that CI aims at (review R40), against 1,283 s for
  release 1.5.1. Its steps share the cores, and `make formal` set the
  length: the scheduler proof's three-slot task took 1,160 s and its cover
  1,121 s there, against 188 s and 45 s on an idle machine (`make
  formal-tasks`), and `make coverage` now runs two more top-level runs.
  Release 1.5's run took 2,867 s on a more loaded machine, so the half hour
  is not held under load.
- Hold slack at BC is thin on `tmg_err` (+3.68 ps), `tmg_cmd` (+9.67 ps),
  `tmg_ratercv` (+9.83 ps), `tmg_bp` (+9.97 ps) and `tmg_uci_enc` (+10.15 ps), against 10 ps of hold uncertainty in the
  SDC. No DRC beyond the router's own count was run, as the kit has no
  sign-off deck. The CRC calculator was
  rewritten twice for synthesis in this build; each version was checked against the release's on every count,
  polynomial and start setting over a basis of remainder and data bits
  (which covers every input, because the update is affine), by simulation
  and not by a proof.
- The check of the paths between units (`make pnr-top-check`) leaves out the
  wires and repeaters between units and the top's clock and reset trees. It
  clocks every unit's clock port at the same time, so the units' own tree
  delays (57 to 66 ps in `tmg_err`, 253 to 294 ps in `tmg_scl` at WC) count
  as skew between units, and it times `rst_n` from the top's port with the
  reset budget of the SDC. Its worst setup path, `rst_n` into the SCL
  engines at +25.36 ps, leaves little room for the reset tree of a real top.
- The command processor's synthesis inside `make pnr` misses its estimate by
  16.24 ps (the estimate does not follow the 300 ps limit of the paths through
  a unit), so its synthesis step ends with status 2 and the layout decides.
- The proof of the descriptor fetch with withdrawn reads (`fetch_withdraw`)
  covers the normal ring's build only: the high-priority ring's occasion
  holds, the scan's share of the shared read client and a set-up that
  changes the base or size are outside it, and its client model follows the
  read client's stop rule in the unit description, which is not itself
  proved on the DMA engine. It assumes that the client is stopped only while
  the fetch is, which was traced through the command processor and register
  file and is not proved. The completion-order harnesses still tie the
  withdrawal to 0. The DMA unit run `dma` stops the normal ring's descriptor
  client alone, and `top_ring_stop`, `top_stop_withdraw` and
  `top_scan_disable` check withdrawal at the ports, the first two also on
  the coverage simulator in `make coverage`. The bounded check of
  `cmd_order` and its occasion cover are not run by `make formal`, as
  before.
- Around a ring set-up, `top_setup_scan` cannot tell at the ports which
  members of an occasion scanned whole before the set-up the block had
  already taken, so it accepts a follower record or an ungrouped one for
  each of them, in ring order. Only 4 of the 82 occasions of its run were
  scanned whole before the set-up.
- After a completion-write error, `top_ring_stop` takes a read first offered
  more than 4 cycles after the error response as a failure, a bound that
  the specification does not give (it states the rule at the `STATUS` read
  that returns `HALTED`).
- The sorter's selection properties are proved at 4 lanes only. At its
  shipped 16 lanes the induction and a depth-4 bounded check ran past 10
  minutes without an answer, so at 16 lanes they are checked by the
  simulation assertions only.
- The scheduler proof assumes fixed job sizes, engines that answer within 3
  cycles of an abort, BP within 6 cycles of its start and output stalls of at
  most 2 cycles; results of jobs that end outside an engine (read errors,
  aborts while queued) have no proved bound. Its list-mode properties leave
  `BP_LIST` and BP's extra count free, but hold every job's list size at
  L = 4 and BP's found flag, class, iteration count and payload constant. The completion-order proof takes
  the admission step and the leader index from inside `tmg_cmd_admit`, holds
  the completion ring's set-up at 0, and leaves the scan's grouping and the
  cache's contents free, which simulation covers. Its shipped-size task took
  200 to 1,632 s with the machine's load, and 1,162 s in the last full run, against a 3,600 s task limit. Mutant
  m64 was proved equivalent with the equivalence passes of Yosys
  (`equiv_make`, `equiv_simple`, `equiv_induct`), not eqy or mcy: eqy split
  the scheduler into 9,941 partitions, which would take hours, and its
  partitioner crashed when asked to merge them.
- Line coverage includes three top-level runs (`top_random_s1`,
  `top_occasion`, `top_uci`); the other top-level runs are not built on the
  coverage simulator. The seven scheduler unit runs that
  stopped on the coverage simulator are back in coverage: the simulator read
  lane 0's stored copy for `$stable` of lane 1 inside a generate loop, and
  the checker now holds its own copy of each lane. The fault hits every
  sampled-value function and the antecedent of `|=>` on a signal declared
  inside a generate loop. The other checkers' uses inside generate loops
  (command processor, channel LLR store, rate recovery) sample only indexed
  module signals, which that simulator evaluates per lane; their unit runs
  pass on both simulators (`doc/verification.rst`, section 1). Other
  temporal forms on such signals were not tried.
- Reduced builds: the SCL engine builds only with `TMG_LIST_MAX` of 2 or 8
  and `TMG_LOG2N_MAX_DEC` of 7 to 9, and the BP engine with `TMG_BP_PES`
  from N/4 to N/2 of the largest N; other sizes stop elaboration on a named
  missing module. Builds above N/4 elements were elaborated but not
  simulated. In a reduced build nothing stops a job beyond its list size or
  N; the reduced builds exist only for layout.
- Gate level: `make gate` runs the synthesized top from x at about one cycle
  a second, so it runs a short decode and not `top_decode`. It has no timing
  (zero delay) and no bound checkers.
- Candidates of noise alone end through the no-progress rule after 9.3 to
  10.3 BP iterations (`make far`), where the latency budget of the
  specification assumed about 6. With BP on for both cells the
  carrier-aggregation load took 76,472 cycles in release 1.2, above the 61,440
  that the target asks of the load with BP off for the second cell; that
  load has no target. In the carrier-aggregation run BP, not SCL, is the
  bottleneck: all eight store slots were held for 82.7 to 85.4 % of the
  occasion (`make occasion-ca`).
- The list engine of an aborted or expired SCL job runs on until the next
  job starts, which discards it; no result depends on it. The sort checker
  leaves out a sort that ends in that start cycle, and the CRC tracker's
  checker states that a leaf fold meeting a start is dropped.
- The UCI encoder forms fewer than 16 coded bits a cycle in the last columns
  of the triangular interleaver (22.6 on average over a block), and after an
  abort it waits for an open table build, up to about 85 cycles. Both figures
  were worked out from the design and are not measured by a test.
- High-priority admission takes 5 cycles for a descriptor that is sent and 4
  for a follower (`make test SELECT=front_cmd_admit`). A dispatch in the first
  cycle after reset now waits for the admission's queue; the full command
  processor cannot dispatch that early, so only the admission's unit run
  reaches the wait. The drain of an aborted ring can
  include a whole LLR buffer read of a job that rate recovery had already
  taken. FATAL is left only by reset, and an abort after FATAL never drains,
  as the specification states.
- The model does not count store or cache ECC events (the testbench's
  error-register view predicts them), and its abort completes at once. It
  predicts `ENGINE` 2 for every SCL result, and the scoreboard takes 2 or 3.
- The specification does not say whether a miscorrected outcome-cache read
  counts in `ECC_CORR` (the block counts it, and the test accepts 0 or 1),
  nor that a load reads each of the N/16 store rows exactly once (the
  persistent-injection test relies on it).
- Some unit testbenches read internal signals (scheduler commit strobes and
  choices, command-processor offer state). The top-level latency, watchdog,
  cache, false-report and two-engine tests read or force signals inside
  `tmg_top` (listed in `doc/verification.rst`). Mutant m48 is killed by one
  test only, and m46 only by a checker assertion.
- `top_seq_wrap` (more than 65,536 records, about an hour) is tagged `long`
  and runs only in `make test-long`; it passed on release 1.0 and was not run
  on this build.
- The BP list mode misses its target of at least 30 % fewer DCIs handed to
  SCL than the single pass (`make bp-list` fails): 10.8 % at E = 216 and
  3.2 % at E = 864 at the reset registers (`BP_AMP` 2, `BP_GATE` `FLIPS` 4,
  `CONV` 1, `OSC` 1), at the lower SCL BLER 1e-2 points of the dead marks
  (-0.85 dB and -7.28 dB). The gate study (`make bp-list-study`, architecture
  section 11.4) evaluated every gate setting with `BP_AMP` 1, 2, 3, 4, 6, 8
  and 12 on the same candidates, and this second reset setting is its best
  one with the noise figure clear of its limit. Transmitted DCIs that BP
  misses at E = 864 mostly end unconverged with 17 or more flips, as 95 % of
  noise candidates do, so every setting that keeps noise candidates below
  0.25 extra attempts stays below about 5 % at E = 864. The reset gate keeps
  the noise figure at 0.142 (E = 108).
- At the same point the mean BP iterations of a resolved DCI at E = 864 are
  8.55 against a limit of 8 (`make bp-list`). The single pass alone takes
  8.06 there, so no gate setting meets this limit at the dead-mark operating
  point. `make bp-list-short` misses it too (8.42, single pass 7.95). It stays
  on the known-issue list of `make ci`, which reports it as known when it
  misses only the SCL share or the iteration count.
- With the reset gate (`CONV` 1), a candidate that carries a DCI for another
  RNTI converges to a codeword whose CRC fails and takes all three extra
  attempts. In the single-cell occasion runs with `BP_LIST` = 3 on this
  build, an occasion took 10 to 15 extra attempts, of which 0 to 6 fell on
  its 26 or 42 noise candidates and the rest on the six candidates that
  carry a DCI (two for the UE, four for other RNTIs) (`make occasion`). The
  gate limit of 0.25 extra attempts is set for noise candidates only, so an
  occasion with many DCIs for other UEs spends up to four BP passes on each
  of them.
- The top-level run `top_uci_wait_r30` (a known issue in its run file) never
  reaches a UCI request aged by two BP builds, and fewer than half of its UCI
  requests wait behind a decode build (6 of 14), which the run also asks of
  its load: code construction takes a UCI request in the first free cycle
  with no decode request waiting, and every decode build needs its own pass
  through rate recovery. Every check of the block in that run passes before
  these two shortfalls of the load, which its `known_miss` names. The order of review
  R30 is checked by the code-construction and scheduler unit runs
  (`codecon_uci`, `bsched_order`), and every SCL build's wait is checked in
  `top_uci_wait`. The UCI wait of at most seven builds (720 cycles) holds for
  any load, and the SCL aging that gives it can make an SCL job's tables wait
  for one UCI build when one engine's SCL requests come less than 740 cycles
  apart (SCL jobs far shorter than N = 512). The run `top_uci_regime` (a
  known issue in its run file) holds each engine's SCL requests 209 to 327
  cycles apart beside 30 UCI jobs, and every wait stays within its bound
  (worst SCL wait 63 cycles, worst UCI wait 102 cycles and 2 builds), but no
  UCI request was aged by SCL builds, which the run asks for. The aging is
  reached in `top_uci_aging`, where short SCL jobs queue behind two long
  ones on both engines: four UCI requests were aged by four SCL builds, two
  of them taken ahead of a waiting SCL request, and the worst UCI wait was
  151 cycles and 5 builds. Under a steady load of the shortest SCL jobs
  (K = E = 36, N = 64, L = 1, BP off) it is not reached, and the run
  `top_uci_aging_steady` fails as a known issue: a build takes 30 cycles,
  but rate recovery starts a job only every 35 to 49 cycles and an engine
  raises its next request only when its job ends, so code construction is
  free about 11 cycles in every 41 and takes each UCI request after at most
  one SCL build. The aging run does not check that the engines are never
  idle for 300 cycles while a job waits, as `top_uci_wait` does, because the
  completion writer (about 32 cycles a record there) falls behind jobs that
  end at their first parity bit, and the engines then wait up to 192 cycles
  for the burst's last records.
- BP builds have no aging against SCL builds, so under a load of short SCL
  jobs from both engines a BP build waits until the SCL requests pause. The
  reorder buffers bound it: the candidates behind the waiting job stop being
  fetched once the buffer of their ring is full.
- A normal-ring job waits in a one-entry slot, so the normal ring admits at
  most one descriptor about every 4 cycles and each normal-ring job takes
  one cycle more to reach its engine; both were worked out from the design.
  At the ports the completion writer sets the pace of both rings: it writes
  one record every 23 cycles at the memory's shortest latency, the body of a
  record only after the previous record's phase write is acknowledged
  (`make test SELECT=top_ring_rate`). The checker property that no UCI job is offered without the
  encoder's ready relies on that ready staying high until the encoder takes
  the job, as `tmg_uci_enc` does.
- BP reported the all-zero MIB for PBCH slots that carry no codeword but
  hold K or more small nonzero LLRs, or AWGN far below the PBCH operating
  point: with few nonzero LLRs BP decides the all-zero word, which qualifies
  as unchanged and passes the PBCH CRC on any input. BP now never counts the
  CRC pass of an all-zero PBCH word (architecture section 7.4), so such a
  slot runs to its BP ending and goes to SCL, which reported none of them.
  `make far-weak` (the model's weak-input sweep, 100 slots a point) reports
  none, and `top_false_list` runs such slots at the top level. With the reset
  gate (`CONV` 1) a weak PBCH slot in the list mode now takes 0.88 to 3.0
  extra attempts on average on some weak sources, which costs BP time only.
  The same rule covers a later list-mode attempt on an all-zero shifted
  input, which no realistic input was found to reach.
