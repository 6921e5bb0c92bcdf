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
| Command processor (`rtl/cmd`) | Descriptor fetch for both rings, all field checks, occasion scan of up to 48 descriptors into a group table matched in parallel, decode groups with the union of RNTIs, roles bound at admission, outcome cache (SECDED, CRC recheck of every follower match), per-member RNTI filtering, reorder buffers of 16 and 4 entries, two-step record writes, abort and drain |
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
`make formal` and `make coverage` (line and branch coverage of the unit runs
and three top-level runs, and the cover points of the top-level runs of
`make test`). The steps run side by side where they can, and mutants and
coverage start after the test runs. Each step's log and wall time are kept
in `build/ci/`. `make test-long` runs the runs tagged `long`, and `make help`
lists the other targets. The simulator, synthesis, layout and equivalence
tools are called only from `tools/`; `tools/README.rst` gives their versions
and the tool that runs each step. `.ci/run` installs the Python packages and
runs `make ci`.

## Results

The figures below were measured on this build. Each names the make target
that produced it; targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| CA-SCL L = 8 gap to the float list-8 decoder at BLER 1e-2, DCI K = 64, E = 216 (4,000 codewords a point, bit-exact model) | at most 0.25 dB | -0.02 dB | `make bler` |
| Same, E = 864 | at most 0.25 dB | -0.08 dB | `make bler` |
| BP share of transmitted DCIs resolved at the SCL BLER 1e-3 point, K = 64, E = 216 (-0.25 dB), mean iterations of those resolved | at least 80 %, at most 8 | 92.3 %, 4.83 (every pass 5.25) | `make bp-target` |
| Same, E = 864 (-6.68 dB) | at least 80 %, at most 8 | 81.2 %, 6.80 (every pass 7.41) | `make bp-target` |
| 48-candidate occasion, levels 1 to 16, two DCI sizes, two DCIs present, BP on, L = 8, from the start descriptor's read to the last record's phase response, worst of three seeds | at most 61,440 cycles | 36,761 ungrouped, 27,463 with overlapping search spaces | `make occasion` |
| SCL latency, N = 512, K = 164, L = 8, BP off, SCL unit run, from the job offer to the result | at most 1,200 cycles | 915 cycles | `make scl-latency` |
| Same job at the top level, from the last LLR read beat to the record's address (an upper bound of the specification's figure) | at most 1,200 cycles | 972 cycles with BP off, 2,898 with BP on | `make scl-latency` |
| BP iteration time, N = 32 to 512 | at most 2n(ceil(N/256) + 3) | 40, 48, 56, 64 and 90 cycles, each at its bound | `make test SELECT=bp_core` |
| UCI encode, A = 1,706, N = 1,024, two code blocks, no bus stall | 600 cycles (E = 8,192), 900 (E = 16,383) | 534 and 821 cycles | `make test SELECT=uci` |
| Code construction, N = 512, K = 164 | at most 100 cycles | 56 cycles | `make test SELECT=codecon_budget` |
| Formal: SCL pointer memory no-alias rule, 4 paths and 3 stages | proved | proved by k-induction (depth 8) | `make formal` |
| Formal: completion order, one record per fetched descriptor with its tag, phase write after the body, with the occasion scan and cache | proved | bounded check to depth 30 passes; cover to depth 26 | `make formal` |
| Timing, synthesis of the whole top at the ASAP7 slow corner, 2,034 ps, this build (1.12 M cells) | 150 ps at the layout estimate on every path, no negative slack in any group | +63.0 ps at the estimate; -4.0 ps between registers at ideal clocks, so `make synth` fails (see known issues) | `make synth` |
| Synthesized netlist of this build started from x: every control output known after reset, then two DCIs and a PBCH decoded | passes | passes (2 tests, 1,125 s) | `make gate` |
| Layout of the sorter, the store and the DMA alone (WC and BC, routed, no router violation) | no negative slack | setup and hold positive at both corners (earlier build of these units) | `make pnr PNR_TOP=tmg_sorter` (and `tmg_llr_store`, `tmg_dma`) |

The five worst paths of that synthesis are listed below (slack in ps).

| Path | Estimate | Ideal clocks |
|---|---|---|
| `u_cmd.u_cache.first_beat_reg` to `u_cmd.u_cache.u_parity.crc_reg` (cache parity CRC) | above +63.0 | -4.0 |
| `u_scl.u_tables.active_reg` to `u_scl.u_planner.base_reg` (table-set select, fan-out over 500) | +63.0 | |
| `u_scl.u_seq.b_capture_reg` to `u_scl.u_psum.sum_reg` (partial-sum capture) | +69.8 | |
| `u_scl.u_prefetch.read_pointer_reg` to the PE operand registers | +74.4 | |
| `rst_n` to `u_bp.u_tables` column memory (synchronous reset input) | +177.9 | |

The test, mutant, formal and coverage figures of the last full run are given
in the section below.

### Last full run

The last `make ci` on a clean clone gave the figures below.

| Check | Result |
|---|---|
| `make lint`, `make elab` | pass |
| `make test` | 413 tests in 77 runs pass, with 442 model self-checks; no run is a known issue |
| `make mutants-ci`, 36 rows (drawn across every unit, deliberate test bugs applied to copies) | 33 killed, m12 proved equivalent by eqy, m11 and m22 waived with the reasons in the table |
| `make bler-short` | gaps of +0.01 dB (E = 216) and +0.15 dB (E = 864) at 1,000 codewords a point |
| `make bp-target-short` | 91.6 % with 4.92 iterations (E = 216), 82.1 % with 6.82 (E = 864) |
| `make formal` | every task passes: `scl_ptr` proof and cover, `cmd_order` bounded to depth 30 and cover |
| `make coverage` | 99.9 % of lines (4,967 of 4,971) and 99.1 % of branches (10,737 of 10,826) over the 53 unit runs; 73 lines and 10 branches excluded with reasons (`dv/coverage`) |
| Wall time of `make ci`, 8 cores | 59 minutes, with a synthesis and a gate-level run sharing the machine |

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

Each line is a missed target, a weakness found by review or by a helper's
report, or a check that was not done, with its reason.

- Timing margin: the review asks for 150 ps of slack at the layout estimate
  on every path, and `make synth` fails on any negative slack. Two attempts
  did not reach it. The first synthesis of the complete top gave +47.9 ps at
  the estimate and +13.7 ps between registers (SCL planner from the table-set
  select, DMA burst address, CRC remainder loops). The second, after
  pipelining the DMA burst address, the register file's reset gating, the SCL
  planner and leaf, and splitting the CRC beat from the remainder, gave
  +6.1 ps and -23.1 ps, the CRC loop of the BP final check failing, so the CRC
  change was taken back. This build gives +63.0 ps at the estimate and
  -4.0 ps between registers on the cache parity CRC, so `make synth` fails by
  4 ps; the five worst paths are in the table above. A synthesis run varies by
  50 to 100 ps between nearly equal RTL.
- Gate level: `make gate` runs the netlist of `make synth` (1.12 M cells)
  from x at about one cycle a second, so it runs a short decode (two DCIs and
  a PBCH, about 1,200 cycles, 19 minutes) and not `top_decode`, which would
  take about 3.6 hours. It has no timing (zero delay) and no bound checkers.
- `make ci` now runs coverage, formal and every mutant, and took 59 minutes
  on 8 cores with other work on the machine, above the 30-minute aim. The
  coverage simulator builds one model per unit run (25 minutes of that run),
  and the SCL and BP runs are the longest.
- BP target margin is thin at E = 864 (81.2 % against 80 %), and only the
  CRC termination mode meets it; the mode "both" resolves 78.9 %.
- Candidates of noise alone end through the no-progress rule after 9.3 to 9.6
  BP iterations, where the plan assumed about 6; the occasion still meets its
  target. BP's false-report rate was seen as 0 in 48,000 passes, which says
  nothing about rates near 1e-6.
- The top-level SCL latency is measured from the last LLR read beat to the
  record's write address, which overstates the specification's figure (last
  LLR stored to the decision).
- The completion-order check is bounded to depth 30 and keeps the 48-entry
  group table and the cache at full size, so it reaches no follower record.
  Its new record-tag property is not yet written as concurrent SVA.
- Coverage counts the unit runs only; the top-level runs do not build on the
  coverage simulator within their limit. Cover points C1 to C12 are sampled
  in each top-level run but not merged across runs.
- Not exercised at the top level: the SCL watchdog expiry (scheduler unit
  tests only), injection into the outcome cache, the follower recheck
  mismatch counting `INTERNAL_ERR`, and watchdog counts in `WDOG_EXP`.
- The UCI encoder forms fewer than 16 coded bits a cycle in the last columns
  of the triangular interleaver (22.6 on average over a block), and after an
  abort it waits for an open table build, up to about 85 cycles.
- A descriptor inside an occasion that carries its own `OCC_START` and is
  rejected with `ERR_OCC_VISIBLE` after being grouped as a leader leaves its
  followers to decode alone; the result is correct but differs from the
  grouping of the specification. High-priority admission takes about 5 cycles
  a descriptor.
- Synthesis warns that `tmg_bp_tables` can read past the end of its
  164-entry info table, which simulates as x and may be any value in a
  netlist; the engine ignores entries at or past K, so no result depends on it.
- Some unit testbenches read internal signals (scheduler commit strobes,
  command-processor offer state), and the front-end unit testbench drives
  reset at rising clock edges.
- `top_seq_wrap` (more than 65,536 records) takes about an hour and is tagged
  `long`; it last passed on an earlier build.
