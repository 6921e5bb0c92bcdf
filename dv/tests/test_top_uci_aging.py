# ---------------------------------------------------------------------------
# test_top_uci_aging.py : UCI requests aged by short SCL builds
# ---------------------------------------------------------------------------
import cocotb

from build_order import AGED_SCL_BUILDS, LONG_GAP, SCL_TARGETS, uci_bound
from engines import NAMES, SCL0, SCL1
from tb.defs import D
from tb.env import run
from test_top_corners import wrong_parity_job
from test_top_uci_regime import UciRegimeLoad, percentile, span_text
from test_top_uci_wait import BUS_ALLOWANCE, UCI_ENCODE_CYCLES
from tmg_model.layout import RING_HP, RING_NP, TYPE_DCI

# smallest legal BP-off DCI: K = E = 36 at N = 64, L = 1
SHORT_K = 36
SHORT_E = 36
SHORT_LOG2N = 6
BATCH = 8


# ===========================================================================
# Shortest SCL jobs on both engines beside UCI jobs
# ===========================================================================
class UciAgingLoad(UciRegimeLoad):
    """BP-off DCI candidates as short as the field checks allow (K = E = 36,
    N = 64, L = 1) keep the high-priority ring full, so both SCL engines
    raise a build request as soon as each can take a job, while UCI jobs on
    the normal ring follow one another. At least one UCI request must be
    aged by four SCL builds and then taken while an SCL request waits, and
    every UCI request must be taken within seven builds and 720 cycles.
    Every record is the model's and no UCI watchdog expires."""

    wdog_uci = UCI_ENCODE_CYCLES + uci_bound(0)[1] + BUS_ALLOWANCE
    candidates = 240
    uci_jobs = 16
    uci_cases = ((12, 64, 6), (20, 100, 7), (40, 120, 7))
    uci_start = 400
    require_decode_waits = True

    def short_dci(self, number):
        return self.jobs.dci(SHORT_K, SHORT_E, log2n=SHORT_LOG2N, list_log2=0,
                             label=f"K{SHORT_K} E{SHORT_E} N64 L1 {number}")

    async def feed_hp(self):
        # Batches keep the ring full with one PI write each, because a PI
        # write a job would hold the ring below the engines' pace.
        fw = self.fw
        sent = 0
        while sent < self.candidates:
            count = min(BATCH, self.candidates - sent)
            batch = [self.short_dci(sent + index) for index in range(count)]
            async with self.publishing:
                await fw.wait_space(RING_HP, count)
                for job in batch:
                    fw.stage(RING_HP, job)
                await fw.publish(RING_HP)
            sent += count

    # -------------------------------------------------------------------------
    # Timing figures
    # -------------------------------------------------------------------------
    def report_regime(self):
        super().report_regime()
        probe, order = self.probe, self.order
        first = self.load_start

        starts = [cycle for cycle, _ in probe.allocations if cycle >= first]
        supply = [later - earlier for earlier, later in zip(starts, starts[1:])]
        last = max((job.result_taken for job in probe.scl_jobs
                    if job.result_taken not in (None, -1)), default=first)
        full, most = probe.slot_occupancy(first, last)
        self.logger.info(f"rate-recovery starts {len(starts)}, {span_text(supply)} cycles "
                         f"apart, median {percentile(supply, 0.5)}; every store slot held "
                         f"for {full} of {last - first} cycles, at most {most} held")

        scl_builds = [build for build in order.builds if build.target in SCL_TARGETS]
        spacing = [later.taken - earlier.taken
                   for earlier, later in zip(scl_builds, scl_builds[1:])]
        idle = [later.taken - earlier.last_write
                for earlier, later in zip(order.builds, order.builds[1:])
                if earlier.last_write is not None]
        self.logger.info(f"SCL takes {span_text(spacing)} cycles apart, median "
                         f"{percentile(spacing, 0.5)}; port idle from a build's last write to "
                         f"the next take {span_text(idle)} cycles, median "
                         f"{percentile(idle, 0.5)}")

        for engine in (SCL0, SCL1):
            jobs = [job for job in probe.jobs_of(engine) if job.result is not None
                    and job.accepted >= first]
            builds = [build for build in order.builds
                      if build.target == SCL_TARGETS[engine] and build.last_write is not None]
            # the next request of an engine against its own last table write
            after_build = []
            for build, following in zip(builds, builds[1:]):
                if following.raised is not None:
                    after_build.append(following.raised - build.last_write)
            decode = [job.result - job.accepted for job in jobs]
            loads = [probe.loading(engine, job.accepted, job.result) for job in jobs]
            self.logger.info(f"{NAMES[engine]}: {len(jobs)} jobs, {span_text(decode)} cycles "
                             f"from acceptance to result, {span_text(loads)} of them loading; "
                             f"next request {span_text(after_build)} cycles after its own last "
                             f"table write, median {percentile(after_build, 0.5)}")

        uci_builds = [build for build in order.builds
                      if build.target == D.CC_TARGET_UCI and build.raised is not None]
        passed = [order.taken_between(SCL_TARGETS, build.raised, build.taken - 1)
                  for build in uci_builds]
        print(f"UCI aging: SCL builds taken in each UCI wait {passed}; "
              f"{sum(1 for count in passed if count >= AGED_SCL_BUILDS)} UCI requests aged by "
              f"{AGED_SCL_BUILDS} SCL builds; rate-recovery starts {span_text(supply)} cycles "
              f"apart (median {percentile(supply, 0.5)}); SCL takes {span_text(spacing)} apart "
              f"(median {percentile(spacing, 0.5)})", flush=True)

    def check_regime(self):
        if self.shortest is None or self.shortest >= LONG_GAP:
            raise AssertionError(f"D = {self.shortest} cycles, not below {LONG_GAP}")
        if not self.ahead:
            raise AssertionError(f"no UCI request aged by {AGED_SCL_BUILDS} SCL builds was taken "
                                 f"while an SCL request waited (D = {self.shortest}, at most "
                                 f"{self.most_scl} SCL builds taken in one UCI wait, decode "
                                 f"builds of at most {self.longest_build} cycles)")


class UciAgingEarlyEnd(UciAgingLoad):
    """The same load with candidates whose first parity bit in decoding
    order is inverted, chosen with the model so that the single path dies at
    that bit: each SCL job ends early as not found, which is the shortest
    SCL job that a legal descriptor gives."""

    def short_dci(self, number):
        job = wrong_parity_job(self.jobs, TYPE_DCI, SHORT_K, SHORT_E, SHORT_LOG2N, 0)
        job.label = f"K{SHORT_K} E{SHORT_E} N64 L1 killed at the first parity bit {number}"
        return job


# ===========================================================================
# Short SCL jobs queued behind two long ones
# ===========================================================================
class UciAgingBurst(UciAgingEarlyEnd):
    """Bursts of two long BP-off candidates (K = 164, E = 864, N = 512,
    L = 8), one for each engine, followed by twelve of the early-ended ones,
    so that the short ones fill the store while the long ones decode. Once
    the long jobs end, each engine raises its next request a few cycles
    after its own build and the two engines keep code construction busy
    with SCL builds until the queue is drained. One UCI job a burst is published at a
    different time after both long jobs started, so that some UCI request is
    raised as the SCL builds begin. At least one of them must be aged by four
    SCL builds and taken while an SCL request waits, and every UCI request
    must be taken within the bounds."""

    short_per_burst = 12
    uci_offsets = tuple(range(700, 1025, 25))
    require_decode_waits = False

    async def feed_hp(self):
        fw, env, probe = self.fw, self.env, self.probe
        self.burst_starts = []
        for number, offset in enumerate(self.uci_offsets):
            await fw.wait_records(60_000)
            A, E, log2n = self.uci_cases[number % len(self.uci_cases)]
            uci_job = self.uci_job(A, E, log2n)
            uci_job.label = f"U{number}, A{A} E{E}, {offset} cycles after the long jobs"
            burst = [self.jobs.dci(164, 864, log2n=9, list_log2=3, label=f"long {number}.{index}")
                     for index in range(2)]
            burst += [self.short_dci(f"{number}.{index}") for index in range(self.short_per_burst)]

            started = len(probe.scl_jobs)
            self.burst_starts.append(env.monitor.cycle)
            async with self.publishing:
                for job in burst:
                    await fw.wait_space(RING_HP, 1)
                    fw.stage(RING_HP, job)
                await fw.publish(RING_HP)
            while len(probe.scl_jobs) < started + 2:
                await env.cycles(1)
            await env.cycles(offset)
            await self.put(RING_NP, uci_job)

    async def feed_np(self):
        return

    def check_engines_busy(self):
        """The early-ended jobs of a burst finish faster than the completion
        writer writes their records, so the last candidates of a burst wait
        for their records while both engines are idle, and the idle limit of
        the steady loads does not apply. The delay from each burst's
        publication to its first SCL acceptance, the record spacing and the
        wait from each burst's last SCL result to its last record are
        reported instead."""
        probe = self.probe
        starts = self.burst_starts + [None]
        delays, tails, spacing = [], [], []
        for published, following in zip(starts, starts[1:]):
            inside = [job for job in probe.scl_jobs if job.accepted >= published
                      and (following is None or job.accepted < following)]
            records = sorted(cycle for entry, cycle in self.records_at
                             if entry.ring == RING_HP and cycle >= published
                             and (following is None or cycle < following))
            if not inside or not records:
                continue
            delays.append(min(job.accepted for job in inside) - published)
            tails.append(records[-1] - max(job.result for job in inside))
            spacing += [later - earlier for earlier, later in zip(records, records[1:])]
        print(f"UCI aging bursts: {span_text(delays)} cycles from a burst's publication to its "
              f"first SCL acceptance; records {span_text(spacing)} cycles apart (median "
              f"{percentile(spacing, 0.5)}); last record {span_text(tails)} cycles after the "
              "burst's last SCL result", flush=True)


@cocotb.test()
async def uci_aged_by_scl_builds(dut):
    await run(UciAgingLoad)


@cocotb.test()
async def uci_aged_by_early_ended_scl_jobs(dut):
    await run(UciAgingEarlyEnd)


@cocotb.test()
async def uci_aged_behind_queued_scl_jobs(dut):
    await run(UciAgingBurst)
