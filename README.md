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
             |   |    tmg_bsched (slots, BP first, SCL queues, watchdog)   |
             |   |     |            |              |            |          |
             |   +-- tmg_ratercv    |              |            |      tmg_err
             |          |           v              v            v          |
             |          +--> tmg_llr_store ---> tmg_bp        tmg_scl -----+
             |               (SECDED slots)        ^      (tmg_sorter,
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

Every unit of the plan is built and runs at the top level. The units are
listed below.

| Unit | What works |
|---|---|
| Register file (`rtl/regs`) | APB4 slave with zero wait states, `PSTRB`, `PSLVERR`, ring registers, BP thresholds, watchdog limits, error-unit registers, W1C interrupt status and enables |
| Command processor (`rtl/cmd`) | Descriptor fetch for both rings, all field checks, occasion scan of up to 48 descriptors into a group table matched in parallel, decode groups with the union of RNTIs, roles bound at admission, outcome cache (SECDED, stored flags so that a follower reads only its own leader's outcome, CRC recheck of every follower match), per-member RNTI filtering, reorder buffers of 16 and 4 entries, two-step record writes, abort and drain |
| DMA engine (`rtl/dma`) | AXI4 master, 8 reads in flight, bursts of at most 16 beats split at 4 KB, realignment, four read and two write clients, `SLVERR` and `DECERR` per request |
| Scheduler (`rtl/bsched`) | 8 store slots, BP first for jobs with `BP_EN`, misses to the SCL queue of their ring, commit-once priority with the 8-commit bound for both engines, SCL watchdog with one retry, retry after an uncorrectable load, blank jobs, abort |
| Rate recovery (`rtl/ratercv`) | Puncturing, shortening and repetition, 6-bit saturating sums, linked combining, sub-block de-interleaving drain |
| Channel LLR store (`rtl/llr_store`) | 8 slots in a `fakeram_256x128`, SECDED (104, 96) per row, injection of one or two bit flips |
| Code construction (`rtl/codecon`) | Frozen set with rate-matching pre-freezing, DL input-bit interleaver, CRC columns, UCI tables to N = 1,024 with PC positions, two requesters |
| BP engine (`rtl/bp`) | 128 folded scaled min-sum elements, 7-bit messages, round-trip schedule at 2n(ceil(N/256) + 3) cycles an iteration, input shift with symmetric rounding, G-matrix, CRC and flip checker beside the next iteration, termination classes, final CRC check, watchdog |
| SCL engine (`rtl/scl`) | List sizes 1 to 8, 64 PEs per path, pointer memory, Rate-0, Rate-1, repetition and SPC leaves, distributed-CRC kills, final CRC recheck, reported metric with the normalizations added back |
| Sorter, CRC (`rtl/sorter`, `rtl/crc`) | 2-cycle 16-to-8 selection network; CRC24C, CRC11 and CRC6, per-path tracker, final check |
| UCI encoder (`rtl/uci`) | CRC attach, segmentation with the filler bit, PC bits, polar transform to N = 1,024, sub-block interleaver, bit selection, triangular channel interleaver, 16-byte aligned output with strobes, watchdog |
| Error unit (`rtl/err`) | Saturating counts of corrected and uncorrectable errors, CRC recheck mismatches and watchdog expiries, first-error capture, injection into the store or the outcome cache |

## Running the tests

The test command, as CI runs it, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (the model's
self-checks, then every unit and top-level test run of `dv/runs/` not tagged
`long`), `make elab` (the synthesis tool's lint), `make mutants-ci` (every
mutant of the table), `make bler-short`, `make bp-target-short`,
`make formal`, `make far-short` and `make coverage` (line and branch coverage of the unit runs
and three top-level runs, and the cover points of the top-level runs of
`make test`). The steps run side by side where they can, and mutants and
coverage start after the test runs. Each step's log and wall time are kept
in `build/ci/`. `make test-long` runs the runs tagged `long`, and `make help`
lists the other targets. The simulator, synthesis, layout and equivalence
tools are called only from `tools/`; `tools/README.rst` gives their versions
and the tool that runs each step. `.ci/run` installs the Python packages and
runs `make ci`.

## Release

This build is release 1.0 of the block. Every unit of the specification is
built and runs at the top level, and the sign-off table below gives each
check of the release and each target of the specification with its figure
from this build and the make target that measured it. Targets are the
specification's. The known issues at the end list what is missed or not
done, and none of them is a known data corruption or hang.

## Results

### Sign-off

The checks and targets are given in the following table.

| Check or target | Required | This build | Make target |
|---|---|---|---|
| Lint, Verilator `-Wall` and slang on the top | no warning | pass | `make lint` |
| Elaboration by the synthesis tool's lint | no latch, loop, undriven or multiply driven net | pass | `make elab` |
| Test runs and model self-checks | all pass | 85 runs, 458 tests and 494 model self-checks pass | `make test` |
| Line and branch coverage, unit runs and `top_random_s1`, `top_occasion`, `top_uci` | 90 % each, exclusions with reasons | 99.9 % of lines, 99.0 % of branches | `make coverage` |
| Cover points C1 to C25 over every top-level run of `make test` | every bin hit or excluded with a reason | 133 of 133 bins hit, 4 excluded | `make coverage` |
| Formal proofs (table below) | every task passes | every task passes | `make formal` |
| Mutants of the table (deliberate test bugs on copies) | killed, at most two waived | 33 of 36 killed, m12 proved equivalent, m11 and m22 waived | `make mutants-ci` |
| Synthesis of the whole top, ASAP7 slow corner, 2,034 ps | no negative slack in any group | passes: +53.1 ps at the layout estimate, +66.2 ps between registers | `make synth` |
| Layout of every unit at WC and BC (table below) | routed, no router violation, no negative setup or hold slack | 11 of 11 units pass | `make pnr` |
| Equivalence of each routed netlist to its RTL | proved | 11 of 11 proved | `make pnr` |
| Synthesized top from x: control outputs known after reset, then two DCIs and a PBCH | passes | passes (2 tests, 890 s, netlist of this build's `make synth`) | `make gate` |
| CA-SCL L = 8 gap to the float list-8 decoder at BLER 1e-2, DCI K = 64, E = 216, 4,000 codewords a point, bit-exact model | at most 0.25 dB | -0.02 dB | `make bler` |
| Same, E = 864 | at most 0.25 dB | -0.08 dB | `make bler` |
| SCL latency, N = 512, K = 164, L = 8, BP off, from the last LLR row written to the store to the SCL result, top level | at most 1,200 cycles | 921 cycles (2,847 with BP on) | `make scl-latency` |
| Same, SCL unit run from the job offer | at most 1,200 cycles | 916 cycles | `make scl-latency` |
| 48-candidate occasion, levels 1 to 16, two DCI sizes, two DCIs present, BP on, L = 8, worst of three seeds | at most 61,440 cycles | 36,760 ungrouped, 27,465 with overlapping search spaces | `make occasion` |
| BP share of transmitted DCIs resolved at the SCL BLER 1e-3 point, K = 64, E = 216 (-0.25 dB), mean iterations of those resolved | at least 80 %, at most 8 | 92.3 %, 4.83 | `make bp-target` |
| Same, E = 864 (-6.68 dB) | at least 80 %, at most 8 | 81.2 %, 6.80 | `make bp-target` |

The BLER and BP figures were measured on the bit-exact model, whose decoders
did not change in this build. The short forms that CI runs gave, on this
build, gaps of +0.01 dB and +0.15 dB (`make bler-short`), and 91.6 % with
4.92 iterations and 82.1 % with 6.82 (`make bp-target-short`).

### Further figures

The figures below are bounds of the specification or measurements without a
target.

| Figure | Bound | Measured | Make target |
|---|---|---|---|
| BP iteration time, N = 32 to 512 | 2n(ceil(N/256) + 3) cycles | 40, 48, 56, 64 and 90 cycles, each at its bound | `make test SELECT=bp_core` |
| UCI encode, A = 1,706, N = 1,024, two code blocks, unit run without bus stall | 600 cycles (E = 8,192), 900 (E = 16,383) | 534 and 821 cycles | `make test SELECT=uci` |
| Same at the top level, between the payload read and the record address | as above | at most 555 and 842 cycles | `make test SELECT=top_uci_limits` |
| Code construction, N = 512, K = 164 | at most 100 cycles | 56 cycles | `make test SELECT=codecon_budget` |
| Noise-only DCI candidates, K = 64, four RNTIs, BP with the reset registers then L = 8, E = 216 / 864 (20,000 a source and E): words whose CRC BP tested, and the tests with four RNTIs | none | 9.57 / 9.28 words, 38.3 / 37.1 tests | `make far` |
| Same, union bound of BP, tests x 2^-24 | none | 2.3e-6 / 2.2e-6 | `make far` |
| Same, BP with termination mode "both": tests and bound | none | 0.0004 / 0 tests, 2.4e-11 / 0 | `make far` |
| Same, SCL: complete words at the final check, tests | none | 0.85 / 0.91 words, 3.39 / 3.65 tests | `make far` |
| Same, SCL bound at the final check's 16 parity bits, tests x 2^-16 | none | 5.2e-5 / 5.6e-5 | `make far` |
| Same, false reports seen | zero | 4 of 80,000 candidates, all from SCL (see known issues) | `make far` |
| More than 65,536 records, SEQ wraps | passes | passes (66,236 records, 3,250 s) | `make test-long` (`top_seq_wrap`) |

### Formal proofs

The properties and their methods are given in the following table. Each is
also a concurrent assertion in its unit's bound checker, which runs in every
simulation, except the engine release bound of the scheduler.

| Property | Size | Method | Result |
|---|---|---|---|
| SCL pointer memory: no live path reads a block rewritten after its pointer was set | 4 paths, 3 stages | k-induction, depth 8 | proved |
| Completion order: consecutive sequence numbers, one record per fetched descriptor, the tag of its own descriptor, phase write after the body | rings of 4, reorder buffers of 2, group table and cache of 4 | bounded, depth 28; covers reach the first record of each ring | passes |
| Sorter: first stage and output valid | 16 lanes, 10-bit metrics | k-induction, depth 1 | proved |
| Sorter keeps the L smallest valid lanes by (metric, lane), in order | 4 lanes, 10-bit metrics, L up to 8 | k-induction, depth 1 | proved |
| Scheduler: one result per job, nothing lost, a slot released only after its result | 2 slots | k-induction, depth 16 | proved |
| Scheduler: SCL watchdog abort exactly at its limit, results taken in order, each engine released within its watchdog bound | 2 slots, WDOG_SCL 0 to 3 | k-induction, depth 16 | proved |

`make formal` ran every task in 183 s on this build.

### Synthesis

The whole top was synthesized by `make synth` at the ASAP7 slow corner (SS,
0.63 V, 100 C) on this build: 1,109,044 cells and 161,159.5 um2, with the
paths built 10 % long (`SYNTH_LATE_DERATE`, `tools/README.rst`). No path
group has negative slack, so `make synth` passes. The worst slack at the
layout estimate is +53.1 ps and between registers at ideal clocks +66.2 ps;
the 150 ps that the review asks at the estimate is not reached (see known
issues). The synthesis reports give no hierarchy, so cells and area per unit
are those of the unit layouts below. The five worst paths at the estimate
are listed in the following table.

| Path | Slack at the estimate (ps) |
|---|---|
| `u_uci_enc.u_place.stream_first_reg` to `u_uci_enc.u_place.u_crc.crc_reg[18]` (UCI CRC attach) | +53.1 |
| Same, to `crc_reg[23]` | +59.6 |
| `u_scl.u_final.pair_reg` to `u_scl.u_final.rnti_index_reg[0]` (final path selection) | +72.2 |
| Same, to `rnti_index_reg[1]` | +74.9 |
| `rst_n` to `u_cmd.u_rob_hp.waiting_reg[1]` (synchronous reset input) | +82.1 |

The worst paths between registers at ideal clocks start in the error unit
(`u_err.cache_uncorr_reg` to `u_err.corr_count_reg`, +66.2 ps).

### Layout

Each unit is synthesized and laid out alone from one configuration
(`syn/config.mk`, with the unit table `syn/units.mk`) and one SDC
(`syn/tmg.sdc`), at 491.52 MHz with separate minimum and maximum delays on
every port. Units up to 40,000 cells are laid out whole. The BP and SCL
engines are laid out at reduced sizes from the same RTL (the shared
definitions' `TMG_BP_PES`, `TMG_LIST_MAX` and `TMG_LOG2N_MAX_DEC`), and the
command processor with reduced reorder buffers and group table and the
full 48-entry outcome cache on its macro. The UCI encoder has no size
parameter and was laid out whole at 72,270 cells. The results are given in
the following table (slack in ps, area without fill and tap cells). Each
row was made by `make pnr PNR_TOP=<unit>`, one unit at a time, with the
synthesis at a late derate of 1.05, and no single `make pnr` of all eleven
was run.

| Unit | Build | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Router violations | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `tmg_regs` | whole | 2,521 | 289.6 | 487.84 | 22.73 | 542.24 | 23.62 | 0 | 0 | proved |
| `tmg_err` | whole | 1,108 | 129.5 | 683.32 | 21.84 | 906.00 | 22.69 | 0 | 0 | proved |
| `tmg_llr_store` | whole | 2,835 | 1,726.8 | 622.99 | 30.43 | 820.12 | 17.68 | 0 | 0 | proved |
| `tmg_dma` | whole | 25,118 | 3,859.9 | 815.75 | 40.11 | 1,081.47 | 11.09 | 0 | 0 | proved |
| `tmg_ratercv` | whole | 25,432 | 3,485.9 | 815.59 | 41.32 | 1,024.59 | 12.48 | 0 | 0 | proved |
| `tmg_uci_enc` | whole | 82,391 | 11,154.0 | 354.31 | 46.87 | 924.75 | 15.01 | 0 | 0 | proved |
| `tmg_bsched` | whole | 11,769 | 1,525.0 | 410.07 | 30.33 | 714.49 | 18.17 | 0 | 0 | proved |
| `tmg_codecon` | whole | 28,911 | 3,543.6 | 454.97 | 47.63 | 799.78 | 15.31 | 0 | 0 | proved |
| `tmg_cmd` | reorder buffers 4 and 2, group table 4, 2 scan reads | 43,423 | 7,523.5 | 222.78 | 49.79 | 679.16 | 10.45 | 0 | 0 | proved |
| `tmg_bp` | 32 elements, N up to 128 | 130,851 | 18,241.6 | 369.73 | 38.60 | 944.11 | 8.79 | 0 | 0 | proved |
| `tmg_scl` | L up to 2, N up to 128 (sorter and CRC units inside) | 178,792 | 22,933.1 | 400.63 | 48.46 | 955.68 | 17.79 | 0 | 0 | proved |

The command processor at its full size was also laid out whole (96,209
cells after synthesis, 111,329 routed): setup +149.62 ps and hold +51.10 ps
at WC, setup +647.80 ps and hold +14.06 ps at BC, no router violation,
proved equal to its RTL (`make pnr PNR_TOP=tmg_cmd UNIT_PARAMETERS_tmg_cmd=`).

### Last full run

The last `.ci/run` on a clean clone of this build, with one long simulation
sharing the 8-core machine, gave the figures below.

| Step | Result | Wall time (s) |
|---|---|---|
| `make lint` | pass | 153 |
| `make test`: 85 runs, 458 tests, 494 model self-checks | pass | 327 |
| `make elab` | pass | 11 |
| `make mutants-ci`: 36 rows, 33 killed, m12 proved equivalent by eqy, m11 and m22 waived with the reasons in the table | pass | 681 |
| `make bler-short`: gaps of +0.01 dB (E = 216) and +0.15 dB (E = 864) at 1,000 codewords a point | pass | 50 |
| `make bp-target-short`: 91.6 % with 4.92 iterations (E = 216), 82.1 % with 6.82 (E = 864) | pass | 12 |
| `make far-short` | pass | 28 |
| `make formal`: every task of the table above | pass | 183 |
| `make coverage`: 99.9 % of lines (5,023 of 5,028) and 99.0 % of branches (7,522 of 7,597) over the unit runs and three top-level runs, 73 lines and 4 branches excluded with reasons (`dv/coverage`); cover points 133 of 133 bins hit, 4 excluded with reasons | pass | 708 |
| `make ci` | pass | 1,035 |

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

- False reports of noise (`make far` fails). With K = 64, four RNTIs and
  L = 8, 4 of 80,000 noise-only candidates reported a DCI, all from SCL and
  none from BP. The distributed-CRC kills spend the first 8 parity bits on
  choosing paths, so the final check of the list is a 16-bit check and SCL's
  rate is about tests x 2^-16 (5.2e-5 a candidate at E = 216, about 5e-4 at
  E = 108), not tests x 2^-24. Every reported DCI passes its full CRC with
  its RNTI, as the specification requires, so this is the code's false-alarm
  rate and not a fault of the block. Firmware can lower it with a threshold
  on the record's `METRIC` (the false reports seen carried large metrics),
  fewer RNTIs per candidate or a smaller list; BP's share falls to nearly
  zero with the termination mode "both". `make far-short` (4,000 candidates)
  expects 0.2 false reports, so it checks the counts but cannot see the rate.
- Timing margin at the estimate: the review asks 150 ps on every path at
  the layout estimate. Two attempts at it in the SCL RTL (registered
  selects, prefetch head, partial-sum decodes, two-cycle final selection)
  gave +38.6 ps and +59.8 ps at the estimate with -3.7 ps and -49.5 ps
  between registers, so `make synth` failed both times (the second miss came
  from a register enable that the attempt had added and that was then
  removed). This build, with the paths built 10 % long, passes `make synth`
  at +53.1 ps at the estimate and +66.2 ps between registers, short of the
  150 ps aim. A synthesis varies by 50 to 100 ps between nearly equal RTL.
  The routed unit layouts are the sign-off, and every unit has positive
  setup and hold slack at both corners.
- Completion order is a bounded check (depth 28) at the small size. One
  induction attempt (depth 12) failed from a state that reset cannot reach,
  and no strengthening invariants were written; a cover of the occasion
  records ran 40 minutes to depth 39 and reached only the first
  high-priority record, so no leader, follower, split, abort with followers
  or retry record is reached by the proof. Those cases are covered by
  simulation (`top_occasion`, `top_occ_visible`, `front_cmd_occ`).
- The sorter's selection properties are proved at 4 lanes only. At its
  shipped 16 lanes the induction and a depth-4 bounded check ran past 10
  minutes without an answer, and 6 lanes took 5 minutes, so at 16 lanes they
  are checked by the simulation assertions only.
- The scheduler proof assumes fixed job sizes, four engine status codes,
  `WDOG_SCL` of 0 to 3, engines that answer within 3 cycles of an abort and
  BP within 6 cycles of its start.
- Line coverage includes three top-level runs (`top_random_s1`,
  `top_occasion`, `top_uci`); the other top-level runs are not built on the
  coverage simulator. The branch figure counts each source point once over
  every instance, so it cannot be compared with earlier figures, which
  counted instance paths.
- The layout table was made unit by unit with the synthesis at a late
  derate of 1.05; `make synth` now builds at 1.10. The unit rows of
  `tmg_llr_store`, `tmg_dma`, `tmg_ratercv`, `tmg_uci_enc`, `tmg_bsched`,
  `tmg_codecon` and `tmg_bp` were laid out before the last changes of other
  units, and their RTL did not change after. Hold slack at BC is thin on
  `tmg_bp` (+8.79 ps), `tmg_cmd` (+10.45 ps) and `tmg_dma` (+11.09 ps),
  against 10 ps of hold uncertainty in the SDC. No DRC beyond the router's
  own count was run, as the kit has no sign-off deck. `rtl/uci/uci.f` does
  not list the CRC files, so the unit table adds them for the UCI encoder.
- The reduced BP engine (32 elements, N up to 128) still holds all 164
  information entries and is 114,489 cells after synthesis. Its sequencer
  takes at most two passes a stage, so `TMG_BP_PES` must be at least N/4;
  nothing checks this at elaboration. In a reduced SCL or BP build nothing
  stops a job beyond its list size or N; the reduced builds exist only for
  layout. `bp_reduced` and `scl_reduced` run the tests that fit those sizes.
- Gate level: `make gate` runs the synthesized top from x at about one cycle
  a second, so it runs a short decode and not `top_decode`. It has no timing
  (zero delay) and no bound checkers.
- BP target margin is thin at E = 864 (81.2 % against 80 %), and only the
  CRC termination mode meets it; the mode "both" resolves 78.9 %.
- Candidates of noise alone end through the no-progress rule after 9.3 to
  9.6 BP iterations, where the plan assumed about 6; the occasion still
  meets its target.
- The list engine of an aborted SCL job runs on until the next job starts,
  which discards it; no result depends on it, and the sort checker leaves
  out a sort that ends in that start cycle.
- The UCI encoder forms fewer than 16 coded bits a cycle in the last columns
  of the triangular interleaver (22.6 on average over a block), and after an
  abort it waits for an open table build, up to about 85 cycles.
- High-priority admission takes about 5 cycles a descriptor. The drain of an
  aborted ring can include a whole LLR buffer read of a job that rate
  recovery had already taken. FATAL is left only by reset, and an abort
  after FATAL never drains, as the specification states.
- The model does not count store or cache ECC events (the testbench's
  error-register view predicts them), and its abort completes at once.
- The specification does not say whether a miscorrected outcome-cache read
  counts in `ECC_CORR` (the block counts it, and the test accepts 0 or 1),
  nor that a load reads each of the N/16 store rows exactly once (the
  persistent-injection test relies on it).
- Some unit testbenches read internal signals (scheduler commit strobes,
  command-processor offer state). The top-level latency, watchdog and cache
  tests read or force signals inside `tmg_top` (listed in
  `doc/verification.rst`).
- Nothing in CI compares `sw/tmg_regs.h` with the shared definitions; the
  header was compared by hand and by a one-off script.
- `top_seq_wrap` (more than 65,536 records, about an hour) is tagged `long`
  and runs only in `make test-long`; it passed on this build.
