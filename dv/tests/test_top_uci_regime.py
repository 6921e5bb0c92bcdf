# ---------------------------------------------------------------------------
# test_top_uci_regime.py : build waits with SCL requests 200 to 740 apart
# ---------------------------------------------------------------------------
import cocotb

from build_order import (AGED_SCL_BUILDS, BUILD_CYCLES, COMMIT_SKEW, LONG_GAP, SCL_TARGETS,
                         TARGET_NAMES, scl_bound, uci_bound)
from engines import NAMES, SCL0, SCL1
from tb.defs import D
from tb.env import run
from test_top_uci_wait import BUS_ALLOWANCE, UCI_ENCODE_CYCLES, UciWaitLoad
from tmg_model.layout import RING_HP

# below two decode builds both engines can hold the port at every free cycle
SHORT_GAP = 2 * BUILD_CYCLES


def percentile(values, share):
    ordered = sorted(values)
    return ordered[min(len(ordered) - 1, int(share * len(ordered)))] if ordered else None


def span_text(values):
    return f"{min(values)} to {max(values)}" if values else "none"


# ===========================================================================
# Short SCL jobs on both engines beside UCI jobs
# ===========================================================================
class UciRegimeLoad(UciWaitLoad):
    """BP-off DCI candidates of small N and L, published at a steady pace,
    keep both SCL engines busy, so that each engine raises a build request
    every 200 to 740 cycles, while UCI jobs on the normal ring follow one
    another. D must lie in that range, and at least one UCI request aged
    by four SCL builds must be taken while an SCL request waits, which then
    waits behind the UCI build. Every wait is checked against the bound of
    the D seen, and WDOG_UCI sits just above the encode bound plus the UCI
    wait bound for every D."""

    long_scl_only = False
    wdog_uci = UCI_ENCODE_CYCLES + uci_bound(0)[1] + BUS_ALLOWANCE
    rounds = 20
    # (N, L, K) with E = N: about 310, 210, 220 and 310 cycles from job to result
    scl_mix = ((256, 1, 164), (128, 2, 40), (256, 1, 40), (256, 1, 164))
    pace = 110
    uci_jobs = 30
    uci_cases = ((1013, 3001, 10), (20, 100, 7), (360, 1088, 10), (40, 120, 7), (64, 400, 9))
    uci_start = 600

    def hp_round(self, number):
        return [self.jobs.dci(K, N, log2n=N.bit_length() - 1, list_log2=L.bit_length() - 1,
                              label=f"N{N} L{L} K{K} {number}.{index}")
                for index, (N, L, K) in enumerate(self.scl_mix)]

    async def feed_hp(self):
        # An engine that runs dry gets its next two commits only a build and a start
        # apart, so jobs go in at a pace the two engines just outrun.
        for number in range(self.rounds):
            for job in self.hp_round(number):
                await self.put(RING_HP, job)
                await self.env.cycles(self.pace)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_order(self):
        try:
            super().check_order()
        finally:
            if getattr(self, "order", None) is not None:
                self.report_regime()
        self.check_regime()

    def request_gaps(self, engine):
        """(commit, time to the engine's next commit) for each commit but the last."""
        stamps = sorted(cycle for cycle, lane, _ in self.env.commits.commits
                        if lane == engine and cycle >= self.load_start)
        return [(earlier, later - earlier) for earlier, later in zip(stamps, stamps[1:])]

    def aged_takes(self):
        """(UCI build, SCL build) for each SCL request that waited at the take
        of a UCI request aged by SCL builds."""
        order = self.order
        found = []
        for build in order.builds:
            if build.target != D.CC_TARGET_UCI or build.raised is None:
                continue
            if not order.aged(build, build.taken)[0]:
                continue
            for scl in order.waiting(build.taken, SCL_TARGETS, COMMIT_SKEW):
                if build in order.wait_of(scl).passed:
                    found.append((build, scl))
        return found

    def report_regime(self):
        order, probe = self.order, self.probe
        self.shortest = order.shortest_scl_gap(self.env.commits)

        # request gaps and job times
        every_gap = []
        for engine in (SCL0, SCL1):
            gaps = [gap for _, gap in self.request_gaps(engine)]
            every_gap += gaps
            short = [(cycle, gap) for cycle, gap in self.request_gaps(engine) if gap < SHORT_GAP]
            times = [job.result - job.accepted for job in probe.jobs_of(engine)
                     if job.result is not None]
            self.logger.info(f"{NAMES[engine]}: {len(gaps)} request gaps of {span_text(gaps)} "
                             f"cycles, median {percentile(gaps, 0.5)}, below {SHORT_GAP} at "
                             f"{short[:4]}; jobs {span_text(times)} cycles from acceptance to "
                             "result")

        # build times
        for target in (D.CC_TARGET_SCL, D.CC_TARGET_SCL1, D.CC_TARGET_UCI):
            times = [build.last_write - build.taken for build in order.builds
                     if build.target == target and build.last_write is not None]
            self.logger.info(f"{TARGET_NAMES[target]} builds {span_text(times)} cycles from take "
                             "to last table write")
        self.longest_build = max((build.last_write - build.taken for build in order.builds
                                  if build.target in SCL_TARGETS and build.last_write is not None),
                                 default=None)

        # aging
        uci_builds = [build for build in order.builds
                      if build.target == D.CC_TARGET_UCI and build.raised is not None]
        self.most_scl = max((order.taken_between(SCL_TARGETS, build.raised, build.taken - 1)
                             for build in uci_builds), default=0)
        aged = sum(1 for build in uci_builds if order.aged(build, build.taken)[0])
        self.ahead = self.aged_takes()
        for uci, scl in self.ahead:
            wait = order.wait_of(scl)
            self.logger.info(f"UCI request raised at {uci.raised}, taken at {uci.taken} ahead of "
                             f"{scl.name} committed at {scl.raised}, taken at {scl.taken} after "
                             f"{wait.builds} builds and {wait.cycles} cycles; builds "
                             f"{order.sequence_text(uci.raised - BUILD_CYCLES, scl.taken)}")

        # worst waits
        scl_waits = order.check_scl_waits(self.shortest)
        uci_waits = order.uci_waits()
        print(f"UCI regime: D = {self.shortest} cycles, request gaps {span_text(every_gap)}, "
              f"median {percentile(every_gap, 0.5)}; decode builds of at most "
              f"{self.longest_build} cycles; at most {self.most_scl} SCL builds taken in one UCI "
              f"wait, {aged} UCI requests aged by {AGED_SCL_BUILDS} SCL builds, "
              f"{len(self.ahead)} SCL requests behind an aged UCI build; worst SCL wait "
              f"{max((wait.cycles for wait in scl_waits), default=None)} cycles and "
              f"{max((wait.builds for wait in scl_waits), default=None)} builds (bound "
              f"{scl_bound(self.shortest)}), worst UCI wait "
              f"{max((wait.cycles for wait in uci_waits), default=None)} cycles and "
              f"{max((wait.builds for wait in uci_waits), default=None)} builds (bound "
              f"{uci_bound(self.shortest)}), over {len(scl_waits)} SCL and {len(uci_waits)} UCI "
              "builds", flush=True)

    def check_regime(self):
        if self.shortest is None or not SHORT_GAP <= self.shortest < LONG_GAP:
            raise AssertionError(f"D = {self.shortest} cycles, outside {SHORT_GAP} to "
                                 f"{LONG_GAP - 1}")
        if not self.ahead:
            raise AssertionError(f"no UCI request aged by {AGED_SCL_BUILDS} SCL builds was taken "
                                 f"while an SCL request waited (D = {self.shortest}, at most "
                                 f"{self.most_scl} SCL builds taken in one UCI wait, decode "
                                 f"builds of at most {self.longest_build} cycles)")


@cocotb.test()
async def uci_regime(dut):
    await run(UciRegimeLoad)
