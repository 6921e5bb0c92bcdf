# ---------------------------------------------------------------------------
# test_top_ring_rate.py : admission rate of the descriptor rings
# ---------------------------------------------------------------------------
import json
import os
from pathlib import Path

import cocotb

from tb.defs import D
from tb.env import run
from test_top_uci import UciOutputs, UciTest
from tmg_model import uci
from tmg_model.layout import (DESC_BYTES, ENGINE_NONE, REC_BYTES, RING_HP, RING_NP,
                              TERM_RESERVED, TYPE_DCI, TYPE_PBCH, TYPE_UCI, Descriptor)

RING_NAMES = {RING_HP: "HP", RING_NP: "NP"}
BEAT_BYTES = 16

# A descriptor is one read burst of 4 beats and a record is two body beats
# and one phase beat, and each AXI channel carries at most one beat a cycle.
DESC_BEATS = 4
RECORD_BEATS = 3
PHASE_STROBES = 0x000F

REJECT_TRAIN = 240
UCI_TRAIN = 16
RING_SIZE = 512
CQ_SIZE = 1024
UCI_SHAPES = [(12, 44, 6), (200, 600, 9)]
ROB_DEPTH = {RING_HP: 16, RING_NP: 4}

# figures of this simulation, so that the file never keeps those of an older one
FIGURES_WRITTEN = []


# ===========================================================================
# Rejected descriptors
# ===========================================================================
def dci(**fields):
    desc = Descriptor(type=TYPE_DCI, K=64, E=216, log2n=8, list_log2=0, rnti_cnt=1,
                      rntis=[0x4321, 0, 0, 0])
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def pbch(**fields):
    desc = Descriptor(type=TYPE_PBCH, K=56, E=864, log2n=9, list_log2=0)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def uci_descriptor(**fields):
    desc = Descriptor(type=TYPE_UCI, K=40, E=200, log2n=8, out_addr=0x100)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


# Each kind fails one field check, and its status is the one that the check
# table of the interface specification gives for it.
REJECTS = {
    RING_NP: [
        ("DCI on NP", lambda: dci(), D.ST_ERR_TYPE),
        ("PBCH K 55", lambda: pbch(K=55), D.ST_ERR_K),
        ("PBCH TERM 3", lambda: pbch(term=TERM_RESERVED), D.ST_ERR_TERM),
        ("UCI output unaligned", lambda: uci_descriptor(out_addr=0x104), D.ST_ERR_ALIGN),
    ],
    RING_HP: [
        ("PBCH on HP", lambda: pbch(), D.ST_ERR_TYPE),
        ("DCI K 165", lambda: dci(K=165, E=864, log2n=9), D.ST_ERR_K),
        ("DCI RNTI count 5", lambda: dci(rnti_cnt=5), D.ST_ERR_RNTI),
        ("DCI TERM 3", lambda: dci(term=TERM_RESERVED), D.ST_ERR_TERM),
        ("DCI BP list at L = 1", lambda: dci(bp_en=1, bp_iter=4, bp_scale=14, bp_list=1),
         D.ST_ERR_BP),
    ],
}


# ===========================================================================
# Port stamps
# ===========================================================================
class RateProbe:
    """Cycle stamps of descriptor reads, buffer reads, output write
    responses and records, all taken at the AXI port."""

    def __init__(self, env):
        self.env = env
        self.fw = env.firmware
        self.monitor = env.monitor
        self.fetches = {RING_HP: [], RING_NP: []}
        self.records = {RING_HP: [], RING_NP: []}
        self.buffer_reads = {}
        self.output_responses = {}
        self.record_bursts = []
        self.windows = []
        self.monitor.ar_listeners.append(self._on_read)
        self.monitor.burst_listeners.append(self._on_burst)
        env.scoreboard.record_listeners.append(self._on_record)

    def watch_uci(self, job):
        plan = uci.plan(job.desc.K, job.desc.E, job.desc.log2n)
        self.windows.append((job, job.desc.in_addr, plan.in_bytes, job.desc.out_addr,
                             plan.out_bytes))

    def _on_read(self, address, beats, cycle):
        for ring, state in self.fw.rings.items():
            offset = address - state.base
            if state.size and 0 <= offset < DESC_BYTES * state.size:
                if beats != DESC_BEATS or offset % DESC_BYTES:
                    raise AssertionError(f"cycle {cycle}: ring {RING_NAMES[ring]} read of {beats} "
                                         f"beats at offset {offset:#x}, not one descriptor")
                self.fetches[ring].append((offset // DESC_BYTES, cycle))
                return
        for job, start, length, _, _ in self.windows:
            first = start - start % BEAT_BYTES
            if first <= address < start + length:
                self.buffer_reads.setdefault(id(job), []).append(cycle)

    def _on_burst(self, burst):
        offset = burst.address - self.fw.layout.cq_base
        if 0 <= offset < REC_BYTES * self.fw.cq_size:
            phase = burst.beats == 1 and burst.data[0][1] == PHASE_STROBES
            self.record_bursts.append((phase, burst.aw_cycle, burst.w_cycles[-1], burst.b_cycle))
            return
        for job, _, _, start, length in self.windows:
            if start <= burst.address < start + length:
                self.output_responses.setdefault(id(job), []).append(burst.b_cycle)

    def _on_record(self, entry, record):
        self.records[record.ring].append((entry, record, self.monitor.cycle))

    def mark(self):
        return {ring: (len(self.fetches[ring]), len(self.records[ring])) for ring in self.records}

    def record_steps(self, first_burst):
        """Mean cycles of each step of a record write over the steady part of
        the bursts from `first_burst` on: body AW to its response, response
        to phase AW, phase AW to its response, and that response to the next
        body AW."""
        records = []
        body = None
        for phase, aw, _, response in self.record_bursts[first_burst:]:
            if not phase:
                body = body or (aw, response)
                body = (body[0], max(body[1], response))
                continue
            records.append((body[0], body[1], aw, response))
            body = None
        first, last = steady_window(len(records))
        window = records[first:last + 1]
        steps = {"body_aw_to_response": [r[1] - r[0] for r in window],
                 "response_to_phase_aw": [r[2] - r[1] for r in window],
                 "phase_aw_to_response": [r[3] - r[2] for r in window],
                 "phase_response_to_next_aw": [b[0] - a[3] for a, b in zip(window, window[1:])]}
        return {name: sum(values) / len(values) for name, values in steps.items()}


def steady_window(count):
    """First and last index of the steady part of a train of `count`."""
    return count // 4, count - 1 - count // 8


def per_item(cycles):
    """Mean cycles between the items of the steady window, with the
    shortest and longest single gap in it."""
    first, last = steady_window(len(cycles))
    if last - first < 8:
        raise AssertionError(f"a train of {len(cycles)} leaves no steady window")
    span = cycles[first:last + 1]
    gaps = [b - a for a, b in zip(span, span[1:])]
    return (span[-1] - span[0]) / (last - first), min(gaps), max(gaps)


# ===========================================================================
# Base
# ===========================================================================
class RingRateTest(UciTest):
    """The memory answers at the shortest latency of its model and never
    pauses a channel. No signal inside the top is read."""

    max_cycles = 80_000
    backpressure = 0.0
    read_latency = (1, 1)
    write_latency = (0, 0)
    internal_probes = False
    suffix = ""

    async def start_rate(self):
        self.fw.model.units.add("uci")
        self.outputs = UciOutputs(self.env)
        await self.fw.setup(hp_size=RING_SIZE, np_size=RING_SIZE, cq_size=CQ_SIZE)
        self.probe = RateProbe(self.env)
        self.figures = {}

    def reject_jobs(self, ring, count):
        kinds = REJECTS[ring]
        jobs = []
        for index in range(count):
            label, make, status = kinds[index % len(kinds)]
            job = self.jobs.raw(make(), label=label)
            job.notes["spec_status"] = status
            jobs.append(job)
        return jobs

    def check_rejects(self, ring, matched):
        for entry, record, _ in matched:
            wanted = entry.job.notes["spec_status"]
            if record.status != wanted or record.engine != ENGINE_NONE or record.found:
                raise AssertionError(f"{entry.job.label}: status {record.status:#x}, engine "
                                     f"{record.engine}, specification gives {wanted:#x} with no "
                                     "engine")

    def check_fetches(self, ring, fetches, jobs):
        slots = [slot for slot, _ in fetches]
        wanted = [job.notes["slot"] for job in jobs]
        if slots != wanted:
            raise AssertionError(f"ring {RING_NAMES[ring]}: descriptor reads of slots "
                                 f"{slots[:8]}..., expected {wanted[:8]}... once each in order")

    async def lone_latency(self, ring):
        """Cycles from a lone rejected descriptor's read to its record."""
        mark = self.probe.mark()[ring]
        job = self.reject_jobs(ring, 1)[0]
        await self.fw.submit(ring, [job])
        await self.fw.wait_records()
        fetches = self.probe.fetches[ring][mark[0]:]
        matched = self.probe.records[ring][mark[1]:]
        self.check_fetches(ring, fetches, [job])
        self.check_rejects(ring, matched)
        return matched[0][2] - fetches[0][1]

    def train_figures(self, ring, mark, jobs, bursts=None):
        fetches = self.probe.fetches[ring][mark[ring][0]:]
        matched = self.probe.records[ring][mark[ring][1]:]
        if len(matched) != len(jobs):
            raise AssertionError(f"ring {RING_NAMES[ring]}: {len(matched)} records for "
                                 f"{len(jobs)} descriptors")
        self.check_fetches(ring, fetches, jobs)
        self.check_rejects(ring, matched)
        record_rate, record_min, record_max = per_item([cycle for _, _, cycle in matched])
        fetch_rate, _, _ = per_item([cycle for _, cycle in fetches])
        depth = ROB_DEPTH[ring]
        opening = [cycle for _, cycle in fetches[:depth]]
        figures = {"descriptors": len(jobs), "cycles_per_record": record_rate,
                   "cycles_per_fetch": fetch_rate, "shortest_gap": record_min,
                   "longest_gap": record_max,
                   f"first_{depth}_fetches_cycles_each":
                       (opening[-1] - opening[0]) / (len(opening) - 1)}
        if bursts is not None:
            figures.update(self.probe.record_steps(bursts))
        return figures

    def check_bounds(self, name, rate, floor, ceiling, floor_reason):
        """Loose sanity bounds; the specification states no rate to meet.

        The floor comes from the beats a descriptor or job needs on one AXI
        channel. The ceiling is the unloaded latency of one descriptor,
        because a ring has several reads in flight and a reorder buffer of
        4 or 16 entries, so a train overlaps its descriptors and can never
        be slower than one at a time.
        """
        if rate < floor:
            raise AssertionError(f"{name}: {rate:.2f} cycles each, below the {floor} cycles that "
                                 f"{floor_reason} need")
        if rate > ceiling:
            raise AssertionError(f"{name}: {rate:.2f} cycles each, above the {ceiling} cycles of "
                                 "one descriptor alone")

    def report(self, name, figures):
        self.figures[name] = figures
        text = ", ".join(f"{key} {value:.2f}" if isinstance(value, float) else f"{key} {value}"
                         for key, value in figures.items())
        self.logger.info(f"RATE {name}: {text}")
        path = Path(os.environ.get("RUN_DIR", ".")) / "ring_rate.json"
        stored = json.loads(path.read_text()) if path.exists() and FIGURES_WRITTEN else {}
        FIGURES_WRITTEN.append(name)
        stored[name] = figures
        path.write_text(json.dumps(stored, indent=1, sort_keys=True) + "\n")

    async def reject_train(self, ring):
        lone = await self.lone_latency(ring)
        mark = self.probe.mark()
        bursts = len(self.probe.record_bursts)
        jobs = self.reject_jobs(ring, REJECT_TRAIN)
        await self.fw.submit(ring, jobs)
        await self.fw.wait_records()
        figures = self.train_figures(ring, mark, jobs, bursts)
        figures["lone_latency"] = lone
        name = f"{RING_NAMES[ring]} rejects{self.suffix}"
        self.report(name, figures)
        self.check_bounds(name, figures["cycles_per_record"], DESC_BEATS, lone,
                          "the 4 read beats of a descriptor")
        self.check_bounds(name + " fetch", figures["cycles_per_fetch"], DESC_BEATS, lone,
                          "the 4 read beats of a descriptor")


# ===========================================================================
# Rejected trains
# ===========================================================================
class NormalRingRejects(RingRateTest):
    """A train of normal-ring descriptors that fail a field check, each
    ending with its error record and no engine."""

    async def scenario(self):
        await self.start_rate()
        await self.reject_train(RING_NP)
        await self.env.finish()


class NormalRingRejectsSlowWrites(NormalRingRejects):
    """The normal-ring train with 4 cycles more before each write response,
    which shows how much of a record's time waits on the memory."""

    write_latency = (4, 4)
    suffix = ", write response 4 cycles later"


class HighPriorityRingRejects(RingRateTest):
    """The same on the high-priority ring."""

    async def scenario(self):
        await self.start_rate()
        await self.reject_train(RING_HP)
        await self.env.finish()


class BothRingsRejects(RingRateTest):
    """Rejected trains on both rings at once, which share the read channel,
    measured over the cycles in which both are in their steady part."""

    async def scenario(self):
        await self.start_rate()
        lone = {ring: await self.lone_latency(ring) for ring in (RING_HP, RING_NP)}
        mark = self.probe.mark()
        jobs = {ring: self.reject_jobs(ring, REJECT_TRAIN) for ring in (RING_HP, RING_NP)}
        for ring in (RING_HP, RING_NP):
            for job in jobs[ring]:
                await self.fw.wait_space(ring, 1)
                self.fw.stage(ring, job)
        await self.fw.publish(RING_HP)
        await self.fw.publish(RING_NP)
        await self.fw.wait_records()

        stamps = {}
        for ring in (RING_HP, RING_NP):
            self.train_figures(ring, mark, jobs[ring])
            stamps[ring] = [cycle for _, _, cycle in self.probe.records[ring][mark[ring][1]:]]
        first = max(stamps[ring][steady_window(REJECT_TRAIN)[0]] for ring in stamps)
        last = min(stamps[ring][-1] for ring in stamps)
        counts = {ring: sum(first < cycle <= last for cycle in stamps[ring]) for ring in stamps}
        if last - first < 256 or min(counts.values()) < 32:
            raise AssertionError(f"both rings in their steady part for cycles {first} to {last} "
                                 f"only, records {counts}")
        span = last - first
        figures = {"window_cycles": span,
                   "hp_records": counts[RING_HP], "np_records": counts[RING_NP],
                   "hp_cycles_per_record": span / counts[RING_HP],
                   "np_cycles_per_record": span / counts[RING_NP],
                   "cycles_per_record_both": span / sum(counts.values()),
                   "hp_lone_latency": lone[RING_HP], "np_lone_latency": lone[RING_NP]}
        self.report("HP and NP rejects together", figures)
        self.check_bounds("both rings", figures["cycles_per_record_both"], DESC_BEATS,
                          max(lone.values()), "the 4 read beats of a descriptor on the shared "
                          "read channel")
        await self.env.finish()


# ===========================================================================
# UCI jobs
# ===========================================================================
class NormalRingUci(RingRateTest):
    """Trains of valid UCI jobs on the normal ring, one shape at a time. The
    per-job time is split at the ports into the encode (payload read to the
    last output write response) and the gap to the next job's payload read."""

    max_cycles = 150_000

    async def scenario(self):
        await self.start_rate()
        for A, E, log2n in UCI_SHAPES:
            lone_job = self.uci_job(A, E, log2n)
            mark = self.probe.mark()
            await self.submit_watched([lone_job])
            lone = self.probe.records[RING_NP][mark[RING_NP][1]][2] - \
                self.probe.fetches[RING_NP][mark[RING_NP][0]][1]

            mark = self.probe.mark()
            jobs = [self.uci_job(A, E, log2n) for _ in range(UCI_TRAIN)]
            await self.submit_watched(jobs)
            matched = self.probe.records[RING_NP][mark[RING_NP][1]:]
            self.check_fetches(RING_NP, self.probe.fetches[RING_NP][mark[RING_NP][0]:], jobs)
            for entry, record, _ in matched:
                if record.status != D.ST_OK or record.engine != ENGINE_NONE:
                    raise AssertionError(f"{entry.job.label}: status {record.status:#x}, engine "
                                         f"{record.engine}")
            record_cycles = [cycle for _, _, cycle in matched]
            rate, shortest, longest = per_item(record_cycles)

            starts = [min(self.probe.buffer_reads[id(job)]) for job in jobs]
            ends = [max(self.probe.output_responses[id(job)]) for job in jobs]
            first, last = steady_window(len(jobs))
            encode = [ends[i] - starts[i] for i in range(first, last + 1)]
            gaps = [starts[i + 1] - ends[i] for i in range(first, last)]
            tails = [record_cycles[i] - ends[i] for i in range(first, last + 1)]
            out_beats = -(-uci.plan(A, E, log2n).out_bytes // BEAT_BYTES)
            figures = {"jobs": len(jobs), "cycles_per_job": rate, "shortest_gap": shortest,
                       "longest_gap": longest, "encode_cycles": sum(encode) / len(encode),
                       "output_to_next_payload_read": sum(gaps) / len(gaps),
                       "output_to_record": sum(tails) / len(tails), "lone_latency": lone}
            name = f"NP UCI A {A} E {E} N {1 << log2n}"
            self.report(name, figures)
            self.check_bounds(name, rate, out_beats + RECORD_BEATS, lone,
                              f"the {out_beats} output and {RECORD_BEATS} record write beats")
        self.finish_check()
        await self.env.finish()

    async def submit_watched(self, jobs):
        fw = self.fw
        for job in jobs:
            await fw.wait_space(RING_NP, 1)
            fw.stage(RING_NP, job)
            self.outputs.expect(job)
            self.probe.watch_uci(job)
        await fw.publish(RING_NP)
        await fw.wait_records()


@cocotb.test()
async def normal_ring_rejects(dut):
    await run(NormalRingRejects)


@cocotb.test()
async def normal_ring_rejects_slow_writes(dut):
    await run(NormalRingRejectsSlowWrites)


@cocotb.test()
async def high_priority_ring_rejects(dut):
    await run(HighPriorityRingRejects)


@cocotb.test()
async def both_rings_rejects(dut):
    await run(BothRingsRejects)


@cocotb.test()
async def normal_ring_uci(dut):
    await run(NormalRingUci)
