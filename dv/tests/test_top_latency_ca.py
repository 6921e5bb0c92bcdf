# ---------------------------------------------------------------------------
# test_top_latency_ca.py : SCL latency on each engine under contention
# ---------------------------------------------------------------------------
import os

import cocotb

from engines import BOTH, NAMES, ONLY, SCL0, SCL1, set_scl_enable, wait_until
from tb.bp_setup import bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import run
from test_top_latency import E, K, LIST_LOG2, LOG2N, TARGET_CYCLES
from test_top_uci import UciTest
from tmg_model.layout import RING_HP, RING_NP

# first guesses, replaced by what each trial measures
DECODE_GUESS = 900
LEAD_GUESS = 250
OFFSETS = (-40, 0, 40)
UCI_DELAYS = (0, 20, 40, 60)
TRIAL_CYCLES = 60_000


def choices(name, default):
    """Comma-separated integers of an environment variable, or the default."""
    text = os.environ.get(name)
    return tuple(int(item) for item in text.split(",")) if text else default


class SclLatencyContended(UciTest):
    """SCL latency of a BP-off job M (N = 512, K = 164, L = 8) on each engine,
    from the last LLR row written to its slot to its SCL result, while the
    other engine loads a job and the table builds of a BP job and of a UCI
    job are ahead of M's own (design review R24).

    The other engine is given a running job X and a committed job O with
    only that engine enabled; both engines are then enabled, a UCI job U is
    published on the normal ring and, a few cycles later, a BP-on job P and
    M on the high-priority ring, timed so that M's LLRs are stored as X ends
    and O starts to load. M commits to the idle engine. For each trial the
    probe tells how many cycles of M's store load met the other engine's,
    and whether the BP and the UCI build were both requested and not yet
    written when rate recovery started M. The target applies to every
    trial, and each engine needs a trial with both kinds of contention."""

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
            for offset in choices("TB_OFFSETS", OFFSETS):
                for delay in choices("TB_UCI_DELAYS", UCI_DELAYS):
                    results[measured].append(await self.trial(measured, offset, delay))
        await env.finish()
        self.finish_check()

        failures = []
        for measured in (SCL0, SCL1):
            trials = results[measured]
            contended = [trial for trial in trials if trial["load_met"] and trial["builds_met"]]
            worst = max(trial["latency"] for trial in trials)
            worst_contended = max((trial["latency"] for trial in contended), default=None)
            print(f"SCL latency contended: {NAMES[measured]} worst {worst} cycles over "
                  f"{len(trials)} trials, {worst_contended} over the {len(contended)} trials with "
                  f"the other engine loading and BP and UCI builds outstanding (target "
                  f"{TARGET_CYCLES})", flush=True)
            if worst > TARGET_CYCLES:
                failures.append(f"{NAMES[measured]}: {worst} cycles")
            if not contended:
                failures.append(f"{NAMES[measured]}: no trial met the other engine's load and "
                                "BP and UCI builds ahead of its own")
        if failures:
            raise AssertionError("; ".join(failures))

    async def trial(self, measured, offset, delay):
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

        # P, M and U timed against the end of X
        publish_at = x_job.accepted + self.decode - self.lead + offset
        while env.monitor.cycle < publish_at - delay:
            await env.cycles(1)
        uci = self.uci_job(1706, 8192, 10)
        uci.label = "U, A1706 E8192"
        await self.submit_uci(RING_NP, [uci])
        while env.monitor.cycle < publish_at:
            await env.cycles(1)
        published = env.monitor.cycle
        taken = len(probe.jobs_of(measured))
        bp_job = jobs.dci(64, 108, log2n=7, list_log2=3, es_n0_db=-4.0, label="P, BP on",
                          **bp_fields())
        m_job = jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=2.0,
                         label=f"M on {NAMES[measured]}")
        await fw.submit(RING_HP, [bp_job, m_job])
        await fw.wait_records(TRIAL_CYCLES)

        # rate recovery takes P and then M
        starts = [(cycle, slot) for cycle, slot in probe.allocations if cycle > published]
        if len(starts) < 2:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: {len(starts)} store "
                                 "slots taken for P and M")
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
        self.lead = stored - published

        # contention
        own = [span for span in probe.loads[measured]
               if span.first >= m_run.accepted and span.first <= m_run.result]
        load_end = own[0].last if own else m_run.accepted
        load_met = probe.loading(other, m_run.accepted, load_end)
        own_target = D.CC_TARGET_SCL if measured == SCL0 else D.CC_TARGET_SCL1
        request = next((span for span in probe.builds
                        if span.kind == own_target and span.first > published), None)
        if request is None:
            raise AssertionError(f"trial {NAMES[measured]} {offset:+d}: no table build "
                                 f"requested for M on {NAMES[measured]}")
        # builds that M's dispatch finds ahead of its own
        ahead = [name for name, target in (("BP", D.CC_TARGET_BP), ("UCI", D.CC_TARGET_UCI))
                 if probe.outstanding(target, dispatched)]
        tables = probe.table_writes(own_target, request.first)
        builds_met = len(ahead) == 2
        self.logger.info(f"trial {NAMES[measured]} offset {offset:+d} UCI {delay}: latency "
                         f"{latency}; M's load {m_run.accepted}..{load_end} met {load_met} "
                         f"cycles of {NAMES[other]} loading; M dispatched at {dispatched} with "
                         f"{' and '.join(ahead) or 'no'} builds outstanding, its build requested "
                         f"at {request.first}, tables written {tables.first if tables else None}"
                         f"..{tables.last if tables else None}, LLRs stored at {stored}")
        return {"latency": latency, "load_met": load_met, "builds_met": builds_met}


@cocotb.test()
async def scl_latency_contended(dut):
    await run(SclLatencyContended)
