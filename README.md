# Temagami-FEC

Temagami-FEC is a 5G NR polar decoder for PDCCH blind search and PBCH, with a
UCI polar encoder planned beside it. Firmware places 64-byte descriptors in two
rings in memory, the block fetches them over its 128-bit AXI4 master, reads the
8-bit channel LLRs, decodes them with a CRC-aided successive-cancellation list
decoder, and writes a 32-byte completion record for every descriptor. Registers
are on APB4 and one level interrupt reports records, drained rings and errors.
The target is one 491.52 MHz clock on ASAP7.

```
            APB4 ---> tmg_regs <---------------------------------+
                         |                                       |
 AXI4 <--> tmg_dma <--> tmg_cmd (rings, checks, reorder, records)|
             ^   ^         |                                     |
             |   |         v                                     |
             |   |    tmg_bsched (slots, dispatch, priority)     |
             |   |     |            |               |            |
             |   +-- tmg_ratercv    |               |            |
             |          |           v               v            |
             |          +--> tmg_llr_store ----> tmg_scl --------+
             |               (SECDED slots)   (tmg_sorter, tmg_crc_*)
             |                                      ^
             |                  tmg_codecon --------+
```

The specification is in `doc/`: `interface.rst` (ports, registers, descriptors,
records, ordering), `architecture.rst` (number formats and the bit-exact
algorithms), `units.rst` (unit ports), `design_review.rst` and
`verification.rst`. The register header for firmware is `sw/tmg_regs.h`.

## Features in this build

The current build decodes DCI candidates and PBCH blocks end to end through
the real top level. The units below are built, and each has its own tests.

| Unit | What works |
|---|---|
| Register file (`rtl/regs`) | APB4 slave with zero wait states, `PSTRB`, `PSLVERR`, ring registers, W1C interrupt status and enables, `PREADY` low in reset |
| Command processor (`rtl/cmd`) | Descriptor fetch for both rings, all 14 field checks in order, per-ring sequence numbers, reorder buffers of 16 and 4 entries, two-step record writes with the phase bit, completion-ring-full stall, abort and drain, descriptor read errors, completion write error halting both rings |
| DMA engine (`rtl/dma`) | AXI4 master, 8 reads in flight, bursts of at most 16 beats split at 4 KB, realignment of unaligned buffers, per-client read regions, `SLVERR` and `DECERR` per request |
| Scheduler (`rtl/bsched`) | 8 store slots, dispatch in ring order, table build overlapped with the LLR fetch, SCL commit with the 8-commit priority bound, read errors, blank (all-zero) jobs completed as not found, one retry after an uncorrectable store error, abort |
| Rate recovery (`rtl/ratercv`) | Puncturing, shortening and repetition, 6-bit saturating sums in arrival order, linked combining, sub-block de-interleaving drain |
| Channel LLR store (`rtl/llr_store`) | 8 slots in a `fakeram_256x128`, SECDED (104, 96) per row, error injection port, round-robin arbitration |
| Code construction (`rtl/codecon`) | Frozen set with the pre-frozen positions of puncturing and shortening, DL input-bit interleaver, CRC columns, tables four entries a write |
| SCL engine (`rtl/scl`) | List sizes 1, 2, 4 and 8, 64 PEs per path, pointer memory, Rate-0, Rate-1, repetition and SPC leaves, 10-bit metrics, distributed-CRC kills with RNTI masks, final CRC recheck |
| Sorter, CRC (`rtl/sorter`, `rtl/crc`) | 2-cycle 16-to-8 selection network; CRC24C, CRC11 and CRC6 calculator and the final check |

Not in this build: the BP engine (every candidate goes straight to SCL, and
records report BP class "not run"), occasion grouping with deduplication and
the outcome cache, the UCI encoder (UCI descriptors that pass their checks
complete with status `UNSUPPORTED`), the error unit (the ECC counters and
first-error register read 0, while the ECC interrupt causes work), and the
engine watchdogs (their limit registers only store values).

## Running the tests

The test command, as CI runs it, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang), `make test` (the model's
self-checks, then every unit and top-level test run of `dv/runs/`),
`make elab` (the synthesis tool's lint: no latch, loop, undriven or multiply
driven net), `make mutants-ci` and `make bler-short`. `make help` lists the
targets. The simulator, synthesis, layout and equivalence tools are called
only from `tools/`; `tools/README.rst` gives their versions and the tool that
runs each step. `.ci/run` installs the Python packages and runs `make ci`.

## Results

The figures below were measured on this build. Each names the make target
that produced it; targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| CA-SCL L = 8 gap to the float list-8 decoder at BLER 1e-2, DCI K = 64, E = 216 (4,000 codewords a point, bit-exact model) | at most 0.25 dB | -0.02 dB (the bit-exact decoder is better) | `make bler` |
| Same, E = 864 | at most 0.25 dB | -0.08 dB | `make bler` |
| SCL latency, N = 512, K = 164, L = 8, BP off, from the job offer (which follows the last LLR stored) to the result, SCL unit run | at most 1,200 cycles | 915 cycles | `make scl-latency` |
| Code construction, N = 512, K = 164 | at most 100 cycles | 55 cycles | `make test SELECT=codecon_budget` |
| Unit and top-level test runs | all pass | 224 tests in 50 runs pass, plus 322 model self-checks; one known-issue run fails (listed below) | `make test` |
| Mutants, 30 drawn across the units | every one caught, at most two waived | 27 killed, 1 proved equivalent (m12), 2 waived (m11, m22, reasons in the table) | `make mutants-ci` |
| Formal: SCL pointer memory no-alias rule, 4 paths and 3 stages | proved | proved by k-induction (depth 8) | `make formal` |
| Formal: completion order, one record per accepted descriptor, phase write after the body | proved | bounded proof to depth 50 passes | `make formal` |
| Timing, synthesis of the whole top at the ASAP7 slow corner, 2,034 ps | no negative slack | +60.9 ps between registers, +37.0 ps by the layout estimate | `make synth` |
| Layout of the sorter, the store and the DMA alone (WC and BC, routed, no router violation) | no negative slack | setup and hold positive at both corners | `make pnr PNR_TOP=tmg_sorter` (and `tmg_llr_store`, `tmg_dma`) |

Not yet measured: the 48-candidate occasion (needs the BP engine and occasion
grouping), the BP resolution rate, the SCL latency at the top level and with
BP on, line and branch coverage against the 90% figure, a layout of the top
(607,000 cells, above the 40,000-cell limit for a whole-block layout) or of
the SCL engine, equivalence of a routed netlist, and gate-level simulation.

## Reference code

py3gpp 0.6.0 supplies the reliability sequence, the input-bit and sub-block
interleaver patterns, the CRC polynomials, polar encoding at N = 2^n_max and
repetition rate matching. The project's own reference code in
`dv/model/tmg_model/` fills its gaps, written from TS 38.212 and checked
against py3gpp wherever both have the step: puncturing and shortening with the
E-dependent frozen set, PC bits, the UCI channel interleaver, UCI
segmentation, and the floating-point CA-SCL list decoder that the BLER target
compares against (py3gpp's decoder is plain SC and ignores the list size).

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature
not yet built, or a weakness found by review, with its reason.

- BP engine not built: every candidate goes to SCL, so the BP resolution
  target and the 48-candidate occasion target are not measured.
- Occasion scan, deduplication, combining groups and the outcome cache not
  built; candidates are decoded one by one. The 16-entry high-priority reorder
  buffer admits at most 16 descriptors at a time, so the plan's occasion scan
  of up to 48 descriptors needs a path of its own.
- UCI encoder not built: UCI descriptors complete with `UNSUPPORTED`.
- Error unit not built: `ECC_CORR`, `ECC_UNCORR`, `ECC_FIRST` and
  `INTERNAL_ERR` read 0. Watchdogs not built: their limit registers only store
  values, and an SCL job that never ends is not retried.
- `top_random_init_s4` fails (known issue): from a random initial state
  (seed 4) the RAM wrapper checker `a_rdata_holds` fires on a reorder-buffer
  array during reset. Not yet analysed; the same test passes from the other
  random states.
- Completion ordering is proved only to a depth of 50 cycles (`make formal`);
  an unbounded attempt stopped undecided after 30 minutes.
- `make coverage` measures 97.5% of lines and 98.2% of branches over the unit
  runs, but Verilator counts only procedural lines, the top-level tests are
  not yet in it, and three runs (`bsched_init`, `codecon_budget`,
  `common_fifo_depth1`) fail on the coverage simulator because bound
  assertions fire from random values before reset. Coverage is not in CI.
- Timing margin is thin: the SCL path-origin path meets the clock by about
  37 ps in the top (`make synth`), and the CRC check path inside the SCL
  engine moved between +170 ps and -7 ps across unrelated edits, so a small
  change there can fail synthesis.
- Synthesis reports that unreset DMA request registers can carry an unknown
  value into scheduler decisions, which matters for the gate-level run from X
  that is not yet done.
- `make ci` takes about 14 minutes on 8 cores, above the 10-minute aim.
- The per-path CRC tracker (`rtl/crc/tmg_crc_track.v`) has its own testbench
  but no bound checker, and its input timing (no valid strobe in the cycle
  after another) is stated only in its testbench.
- The reported `METRIC` of a found DCI is the chosen path's metric after the
  normalization, so it is 0 whenever the best path is chosen.
