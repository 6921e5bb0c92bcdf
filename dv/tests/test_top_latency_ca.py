# ---------------------------------------------------------------------------
# test_top_latency_ca.py : SCL latency on each engine under contention
# ---------------------------------------------------------------------------
import os

import cocotb

from build_order import TARGET_NAMES
from engines import BOTH, NAMES, ONLY, SCL0, SCL1, set_scl_enable, wait_until
from tb.bp_setup import bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import run
from test_top_latency import E, K, LIST_LOG2, LOG2N, TARGET_CYCLES
from test_top_uci import UciTest
from tmg_model.layout import RING_HP, RING_NP

# first guesses, replaced by what each arrangement measures
DECODE_GUESS = 900
LEAD_GUESS = 210
OFFSETS = (-8, -5, -2, 1, 4, 7)
# UCI jobs of U, the second with a shorter build
UCI_JOBS = ((1706, 8192, 10), (1013, 3001, 10))
TRIAL_CYCLES = 60_000


def choices(name, default):
    """Comma-separated integers of an environment variable, or the default."""
    text = os.environ.get(name)
    return tuple(int(item) for item in text.split(",")) if text else default


class SclLatencyContended(UciTest):
    """SCL latency of a BP-off job M (N = 512, K = 164, L = 8) on each engine,
    from the last LLR row written to its slot to its SCL result, while the
    other engine loads a job and the table builds of a BP job and of a UCI
    job are pending (design review R24).

    The other engine is given a running job X and a committed job O with
    only that engine enabled, and both engines are then enabled. A UCI job U
    on the normal ring, then a BP-on job P and M on the high-priority ring,
    are published at a time that the previous arrangement measured, so
    that M's LLRs are stored as X ends and O starts to load. U reaches the
    encoder a few cycles before rate recovery starts P, its build is taken
    at once and runs past M's dispatch, and P's BP build waits behind it.
    M commits to the idle engine. The first arrangement on each engine
    calibrates the timing and is not a trial. Every trial must reach the
    full contention: M's store load meets the other engine's, and the BP and
    the UCI build are both requested and not yet written when rate recovery
    starts M. A trial that misses it fails, and the target applies to every
    trial."""

    backpressure = 0.0
    read_latency = (2, 8)
    max_cycles = 800_000

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start_uci(np_size=8, cq_size=32)
        await chosen_registers(fw)
        self.probe = EngineProbe(env.dut, env.monitor)
        self.decode = DECODE_GUESS
        self.lead = LEAD_GUESS
        results = {SCL0: [], SCL1: []}
        for measured in (SCL0, SCL1):
            calibration = await self.trial(measured, 0, 0)
            self.logger.info(f"calibration on {NAMES[measured]}: latency "
                             f"{calibration['latency']}, contention "
                             f"{'reached' if calibration['reached'] else 'not reached'}")
            for offset in choices("TB_OFFSETS", OFFSETS):
                for uci_index in range(len(UCI_JOBS)):
                    results[measured].append(await self.trial(measured, offset, uci_index))
        await env.finish()
        self.finish_check()

        failures = []
        for measured in (SCL0, SCL1):
            trials = results[measured]
            missed = [trial["name"] for trial in trials if not trial["reached"]]
            contended = [trial for trial in trials if trial["reached"]]
            worst = max(trial["latency"] for trial in trials)
            worst_contended = max((trial["latency"] for trial in contended), default=None)
            print(f"SCL latency contended: {NAMES[measured]} worst {worst_contended} cycles over "
                  f"the {len(contended)} of {len(trials)} trials with the other engine loading "
                  f"and BP and UCI builds pending (target {TARGET_CYCLES}); worst of all trials "
                  f"{worst}", flush=True)
            if worst > TARGET_CYCLES:
                failures.append(f"{NAMES[measured]}: {worst} cycles")
            if missed:
                failures.append(f"{NAMES[measured]}: trials {', '.join(missed)} did not reach "
                                "the other engine's load with BP and UCI builds pending")
        if failures:
            raise AssertionError("; ".join(failures))

    async def trial(self, measured, offset, uci_index):
        fw, jobs, env, probe = self.fw, self.jobs, self.env, self.probe
        other = 1 - measured
        await fw.wait_records(TRIAL_CYCLES)

        # X runs on the other engine and O is committed behind it
        await set_scl_enable(fw, ONLY[other])
        before = env.commits.count(other)
        started = len(probe.jobs_of(other))
        blockers = [jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=2.0,
                             label=f"X on {NAMES[other]}"),
                    jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=2.0,
                             label=f"O on {NAMES[other]}")]
        await fw.submit(RING_HP, blockers)
        await wait_until(env, lambda: env.commits.count(other) >= before + 2
                         and len(probe.jobs_of(other)) > started, TRIAL_CYCLES,
                         f"X started and O committed on {NAMES[other]}")
        await set_scl_enable(fw, BOTH)
        x_job = probe.jobs_of(other)[started]

        # P and M timed against the end of X, U against M's dispatch
        publish_at = x_job.accepted + self.decode - self.lead + offset
        while env.monitor.cycle < publish_at:
            await env.cycles(1)
        taken = len(probe.jobs_of(measured))
        bp_job = jobs.dci(40, 64, log2n=6, list_log2=3, es_n0_db=-4.0, label="P, BP on",
                          **bp_fields())
        m_job = jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=2.0,
                         label=f"M on {NAMES[measured]}")
        # U first, so its build starts before P's BP request is raised
        A, uci_e, uci_log2n = UCI_JOBS[uci_index]
        uci = self.uci_job(A, uci_e, uci_log2n)
        uci.label = f"U, A{A} E{uci_e}"
        requests = len(probe.uci_builds)
        pm_published = env.monitor.cycle
        await self.submit_uci(RING_NP, [uci])
        await fw.submit(RING_HP, [bp_job, m_job])
        await fw.wait_records(TRIAL_CYCLES)
        if len(probe.uci_builds) <= requests:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: no UCI table request")
        uci_raised = probe.uci_builds[requests].first

        # rate recovery takes P and then M
        starts = [(cycle, slot) for cycle, slot in probe.allocations if cycle > pm_published]
        if len(starts) < 2:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: {len(starts)} store "
                                 "slots taken for P and M")
        p_dispatched = starts[0][0]
        dispatched, m_slot = starts[1]
        m_run = next((job for job in probe.jobs_of(measured)[taken:] if job.slot == m_slot),
                     None)
        if m_run is None or m_run.result is None:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: M (slot {m_slot}) "
                                 f"not decoded on {NAMES[measured]}")
        stored = probe.last_store_write(m_run.slot, m_run.accepted)
        latency = m_run.result - stored
        if x_job.result is not None:
            self.decode = x_job.result - x_job.accepted
        self.lead = stored - pm_published

        # contention
        own = [span for span in probe.loads[measured]
               if span.first >= m_run.accepted and span.first <= m_run.result]
        load_end = own[0].last if own else m_run.accepted
        load_met = probe.loading(other, m_run.accepted, load_end)
        own_target = D.CC_TARGET_SCL if measured == SCL0 else D.CC_TARGET_SCL1
        request = next((span for span in probe.builds
                        if span.kind == own_target and span.first > pm_published), None)
        if request is None:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: no table build "
                                 f"requested for M on {NAMES[measured]}")
        # builds that M's dispatch finds ahead of its own
        ahead = [name for name, target in (("BP", D.CC_TARGET_BP), ("UCI", D.CC_TARGET_UCI))
                 if probe.outstanding(target, dispatched)]
        tables = probe.table_writes(own_target, request.first)
        builds_met = len(ahead) == 2
        reached = load_met > 0 and builds_met
        name = f"{NAMES[measured]} {offset:+d} {uci.label}"
        self.logger.info(f"trial {name}: latency {latency}; M's load {m_run.accepted}..{load_end} "
                         f"met {load_met} cycles of {NAMES[other]} loading; M dispatched at "
                         f"{dispatched} with {' and '.join(ahead) or 'no'} builds pending, its "
                         f"build requested at {request.first}, tables written "
                         f"{tables.first if tables else None}..{tables.last if tables else None}, "
                         f"LLRs stored at {stored}; U requested at {uci_raised}, P dispatched at "
                         f"{p_dispatched}; contention "
                         f"{'reached' if reached else 'NOT reached'}")
        last = tables.last if tables else m_run.accepted
        uci_tables = probe.table_writes(D.CC_TARGET_UCI, uci_raised)
        self.logger.info(f"U's tables written {uci_tables.first if uci_tables else None}.."
                         f"{uci_tables.last if uci_tables else None}; builds taken: " + " ".join(
            f"{TARGET_NAMES.get(target)}@{cycle}" for cycle, target in probe.takes
            if pm_published <= cycle <= last))
        return {"latency": latency, "reached": reached, "name": name}


@cocotb.test()
async def scl_latency_contended(dut):
    await run(SclLatencyContended)
