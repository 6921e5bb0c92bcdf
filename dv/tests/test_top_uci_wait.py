# ---------------------------------------------------------------------------
# test_top_uci_wait.py : UCI table waits under a steady decode load
# ---------------------------------------------------------------------------
import cocotb
from cocotb.triggers import Lock

from build_order import (AGED_BP_BUILDS, AGED_SCL_BUILDS, BUILD_CYCLES, SCL_TARGETS, BuildOrder,
                         uci_bound)
from engines import NAMES, SCL0, SCL1
from tb.bp_setup import CHOSEN, bp_fields, bp_outcome, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import run
from test_top_uci import UciTest
from tmg_model import uci
from tmg_model.layout import BP_RESOLVED, RING_HP, RING_NP, SCL_ENGINES

WDOG_UCI_RESET = 0x10000
# interface specification, section 4.4: A = 1,706, E = 8,192 encodes within 600 cycles
UCI_ENCODE_CYCLES = 600
UCI_LONGEST = (1706, 8192, 10)
# the tight limit sits this far above the encode bound plus the wait bound, for
# the payload read and output writes that share the bus with the decode load
BUS_ALLOWANCE = 100
# a DCI candidate reaches an engine within this many cycles of an idle one
IDLE_LIMIT = 300


# ===========================================================================
# Port timing of UCI jobs
# ===========================================================================
class UciPortTimes:
    """First payload read address and last output write response of each UCI
    job, from the AXI ports."""

    def __init__(self, env):
        self.jobs = []
        self.first_read = {}
        self.last_response = {}
        env.monitor.ar_listeners.append(self._on_ar)
        env.monitor.burst_listeners.append(self._on_burst)

    def add(self, job):
        plan = uci.plan(job.desc.K, job.desc.E, job.desc.log2n)
        self.jobs.append((job, (job.desc.in_addr, job.desc.in_addr + plan.in_bytes),
                          (job.desc.out_addr, job.desc.out_addr + plan.out_bytes)))

    def _owner(self, address, which):
        for job, payload, output in self.jobs:
            start, stop = payload if which == 0 else output
            if start - start % 16 <= address < stop:
                return job
        return None

    def _on_ar(self, address, beats, cycle):
        job = self._owner(address, 0)
        if job is not None:
            self.first_read.setdefault(id(job), cycle)

    def _on_burst(self, burst):
        job = self._owner(burst.address, 1)
        if job is not None:
            self.last_response[id(job)] = max(self.last_response.get(id(job), 0), burst.b_cycle)

    def span(self, job):
        """Cycles from the payload read to the last output write response, a
        reading that lies inside the job's time in the encoder."""
        first = self.first_read.get(id(job))
        last = self.last_response.get(id(job))
        return None if first is None or last is None else last - first


# ===========================================================================
# Steady decode load with UCI jobs waiting
# ===========================================================================
class UciWaitLoad(UciTest):
    """BP-off DCI candidates (N = 512, K = 164, L = 8) and short BP-on
    candidates that BP resolves keep the high-priority ring full, so both
    SCL engines and BP take jobs back to back, while UCI jobs on the normal
    ring follow one another and wait for their tables. Every record is the
    model's, no UCI watchdog expires, BP or an SCL engine holds a job
    whenever a candidate waits, and code construction follows the rank
    rule at every take. Every SCL job has N = 512, for which the
    code-construction specification bounds a UCI request's wait by 5 builds
    and 520 cycles, and its tables are written within a build's time of its
    take. A BP-on candidate that reaches SCL fails the test, because the
    bound would not apply."""

    backpressure = 0.0
    read_latency = (2, 8)
    max_cycles = 400_000
    wdog_uci = WDOG_UCI_RESET
    rounds = 8
    long_per_round = 2
    short_per_round = 14
    uci_jobs = 16
    uci_cases = (UCI_LONGEST, (200, 1100, 10), (360, 1088, 10), (64, 400, 9),
                 (1013, 3001, 10))
    uci_gaps = (0,)
    uci_start = 1_500
    need_aged = False
    long_scl_only = True
    one_uci_at_a_time = True
    require_decode_waits = True

    def short_bp(self, label):
        """A short BP-on candidate that the model's BP pass resolves."""
        for _ in range(20):
            job = self.jobs.dci(40, 64, log2n=6, list_log2=3, label=label, **bp_fields())
            if bp_outcome(job, CHOSEN).cls == BP_RESOLVED:
                return job
        raise AssertionError("no noise-free N = 64 candidate that BP resolves in 20 tries")

    def hp_round(self, number):
        batch = [self.jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=2.0,
                               label=f"BP off {number}.{index}")
                 for index in range(self.long_per_round)]
        return batch + [self.short_bp(f"BP on {number}.{index}")
                        for index in range(self.short_per_round)]

    async def put(self, ring, job):
        """Publishes one job; the model reads every ring at a PI write, so
        the two feeders publish in turn."""
        fw = self.fw
        await fw.wait_space(ring, 1)
        async with self.publishing:
            fw.stage(ring, job)
            if ring == RING_NP:
                self.outputs.expect(job)
                self.port_times.add(job)
                self.uci_list.append(job)
            await fw.publish(ring)

    async def feed_hp(self):
        for number in range(self.rounds):
            for job in self.hp_round(number):
                await self.put(RING_HP, job)

    async def feed_np(self):
        fw, env = self.fw, self.env
        # the first UCI job goes in once the decode load has filled the engines
        while env.monitor.cycle < self.load_start + self.uci_start:
            await env.cycles(8)
        for index in range(self.uci_jobs):
            A, E, log2n = self.uci_cases[index % len(self.uci_cases)]
            job = self.uci_job(A, E, log2n)
            job.label = f"U{index}, A{A} E{E}"
            await self.put(RING_NP, job)
            # one UCI job at a time, because a queued one holds the decode
            # jobs until the encoder is free (UciQueueStall)
            while self.one_uci_at_a_time and self.env.scoreboard.pending(RING_NP):
                await env.cycles(4)
            await env.cycles(self.uci_gaps[index % len(self.uci_gaps)])

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start_uci(np_size=8, cq_size=32)
        await chosen_registers(fw)
        await fw.write_reg(D.REG_WDOG_UCI, self.wdog_uci)
        if await fw.read_reg(D.REG_WDOG_UCI) != self.wdog_uci:
            raise AssertionError(f"WDOG_UCI does not read back {self.wdog_uci}")
        self.probe = EngineProbe(env.dut, env.monitor)
        if self.probe.table_writer is None or self.probe.uci_taker is None:
            raise AssertionError("no instance in the top with the table write port and the UCI "
                                 "request port")
        self.logger.info(f"table writes of {self.probe.table_writer._name}, UCI takes of "
                         f"{self.probe.uci_taker._path}")
        self.port_times = UciPortTimes(env)
        self.uci_list = []
        self.publishing = Lock()
        self.records_at = []
        env.scoreboard.record_listeners.append(
            lambda entry, record: self.records_at.append((entry, env.monitor.cycle)))
        self.load_start = env.monitor.cycle
        feeders = [cocotb.start_soon(self.feed_hp()), cocotb.start_soon(self.feed_np())]
        for feeder in feeders:
            await feeder
        await env.finish()
        self.finish_check()
        expiries = await fw.read_reg(D.REG_WDOG_EXP)
        if expiries:
            raise AssertionError(f"WDOG_EXP {expiries} after the load with WDOG_UCI "
                                 f"{self.wdog_uci}")
        self.check_order()

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_order(self):
        env, probe = self.env, self.probe
        short = [entry.job.label for entry, record in env.scoreboard.matched[RING_HP]
                 if record.engine in SCL_ENGINES and entry.job.desc.log2n != 9]
        if short and self.long_scl_only:
            raise AssertionError(f"jobs {short[:4]} reached SCL with N below 512")
        order = BuildOrder(probe, env.commits, first=self.load_start)
        self.order = order
        contested = order.check_rank()
        order.check_built()
        # every SCL job of the long load has N = 512, which the specification
        # places in the rows of D of 740 cycles or more
        gap = order.shortest_scl_gap(env.commits)
        scl_waits = order.check_scl_waits(None if self.long_scl_only else gap)
        most_builds, most_cycles = uci_bound(None if self.long_scl_only else gap)
        waits = order.uci_waits()
        if len(waits) != len(self.uci_list):
            order.raise_violations("build order")
            raise AssertionError(f"{len(waits)} UCI builds taken for {len(self.uci_list)} UCI "
                                 "jobs")
        counts = {name: sum(1 for build in order.builds if build.name == name)
                  for name in ("SCL0", "SCL1", "BP", "UCI")}
        buckets = {}
        for build in order.builds:
            buckets[build.taken // 1000] = buckets.get(build.taken // 1000, 0) + 1
        self.logger.info(f"builds by target {counts}; builds taken in each 1,000 cycles "
                         f"{sorted(buckets.items())}")
        self.logger.info(f"build order: {len(order.builds)} builds, {contested} taken while "
                         f"another request waited; shortest time between two commits of one "
                         f"engine {gap} cycles")
        faults = []
        decode_seen = aged = scl_aged = 0
        for job, wait in zip(self.uci_list, waits):
            bp = sum(1 for build in wait.passed if build.target == D.CC_TARGET_BP)
            scl = sum(1 for build in wait.passed if build.target in SCL_TARGETS)
            aged += bp >= AGED_BP_BUILDS
            scl_aged += scl >= AGED_SCL_BUILDS
            decode = bp + scl + (wait.in_progress is not None
                                 and wait.in_progress.target != D.CC_TARGET_UCI)
            decode_seen += decode > 0
            built = wait.build.last_write - wait.raised if wait.build.last_write else None
            span = self.port_times.span(job)
            self.logger.info(f"{job.label}: UCI request raised at {wait.raised}, taken at "
                             f"{wait.taken} after {wait.cycles} cycles and {wait.builds} builds "
                             f"(in progress {wait.in_progress.name if wait.in_progress else '-'}"
                             f", {bp} BP, {scl} SCL); tables done {built} cycles after the "
                             f"raise; payload read to last output response {span}; builds "
                             f"{order.sequence_text(wait.raised - 150, wait.taken + 150)}")
            if wait.builds > most_builds or wait.cycles > most_cycles:
                faults.append(f"{job.label} waited {wait.builds} builds and {wait.cycles} "
                              f"cycles")
            if (job.desc.K, job.desc.E, job.desc.log2n) == UCI_LONGEST and span is not None \
                    and span > UCI_ENCODE_CYCLES + most_cycles + BUS_ALLOWANCE:
                faults.append(f"{job.label}: {span} cycles from its payload read to its last "
                              "output response")
        longest = max(wait.cycles for wait in waits)
        deepest = max(wait.builds for wait in waits)
        print(f"UCI table wait: at most {longest} cycles and {deepest} builds over "
              f"{len(waits)} UCI jobs, {decode_seen} behind decode builds, {aged} passed by "
              f"{AGED_BP_BUILDS} BP builds, {scl_aged} by {AGED_SCL_BUILDS} SCL builds (bound "
              f"{most_cycles} cycles, {most_builds} builds at D = {gap}); "
              f"{contested} builds taken while another request waited; SCL "
              f"requests waited at most {max((wait.builds for wait in scl_waits), default=0)} "
              f"builds; WDOG_UCI "
              f"{self.wdog_uci}", flush=True)
        order.raise_violations("build order")
        if faults:
            raise AssertionError("; ".join(faults))

        # the load must have met the UCI requests
        for engine in (SCL0, SCL1):
            if len(order.scl_commits(engine)) < 4:
                raise AssertionError(f"{NAMES[engine]} took {len(order.scl_commits(engine))} "
                                     "jobs during the load")
        # shortfalls of the load itself come after every check of the block
        shortfalls = []
        if self.require_decode_waits and decode_seen < len(waits) // 2:
            shortfalls.append(f"only {decode_seen} of {len(waits)} UCI requests waited for a "
                              "decode build")
        self.check_engines_busy()
        if self.need_aged and not aged:
            shortfalls.append("no UCI request was passed by two BP builds")
        if shortfalls:
            raise AssertionError("load short of its regime: " + "; ".join(shortfalls))


    def check_engines_busy(self):
        """BP or an SCL engine holds a job whenever a DCI candidate waits for
        its record, but for spans of at most IDLE_LIMIT cycles."""
        probe = self.probe
        busy = [(job.accepted, job.result_taken) for job in probe.scl_jobs + probe.bp_jobs
                if job.result_taken not in (None, -1)]
        waiting = [(entry.published, cycle) for entry, cycle in self.records_at
                   if entry.ring == RING_HP]
        first = min(start for start, _ in waiting)
        last = max(end for _, end in waiting)
        engaged = bytearray(last - first + 1)
        pending = bytearray(last - first + 1)
        for flags, spans in ((engaged, busy), (pending, waiting)):
            for start, end in spans:
                for cycle in range(max(start, first), min(end, last) + 1):
                    flags[cycle - first] = 1
        longest = run_length = 0
        at = start_of_run = None
        for offset in range(last - first + 1):
            if pending[offset] and not engaged[offset]:
                if run_length == 0:
                    start_of_run = first + offset
                run_length += 1
                if run_length > longest:
                    longest, at = run_length, start_of_run
            else:
                run_length = 0
        print(f"Decode beside UCI jobs: longest span with BP and both SCL engines idle "
              f"and a DCI candidate waiting {longest} cycles (from cycle {at}; limit "
              f"{IDLE_LIMIT})", flush=True)
        if longest > IDLE_LIMIT:
            raise AssertionError(f"BP and both SCL engines idle for {longest} cycles from cycle "
                                 f"{at} while DCI candidates waited")


class UciWaitShortScl(UciWaitLoad):
    """The load with short BP-off candidates (N = 64, L = 1) in place of the
    long ones, so the SCL engines raise build requests far more often and
    the wait bounds for SCL requests less than 740 cycles apart apply. The
    UCI watchdog at its reset value must not expire."""

    long_scl_only = False
    long_per_round = 6
    short_per_round = 10
    rounds = 10

    def hp_round(self, number):
        batch = []
        for index in range(self.short_per_round):
            batch.append(self.short_bp(f"BP on {number}.{index}"))
            if index < self.long_per_round:
                batch.append(self.jobs.dci(40, 64, log2n=6, list_log2=0, es_n0_db=1.0,
                                           label=f"BP off N64 {number}.{index}"))
        return batch


class UciWaitTightWatchdog(UciWaitLoad):
    """The same load with only the longest UCI job (A = 1,706, E = 8,192) and
    WDOG_UCI just above the encode bound plus the wait bound, which no job
    may reach."""

    wdog_uci = UCI_ENCODE_CYCLES + uci_bound(None)[1] + BUS_ALLOWANCE
    uci_cases = (UCI_LONGEST,)
    uci_jobs = 10


# ===========================================================================
# SCL build ahead of an aged UCI request (design review R30)
# ===========================================================================
class SclBeforeAgedUci(UciWaitShortScl):
    """Bursts of a short BP-on candidate that BP resolves and two short BP-off
    candidates in turn, on idle engines, with a UCI job published at a
    different point of each burst: BP requests come as BP starts each
    candidate and SCL requests fill the port between them, so a UCI request
    can age while BP-off candidates commit to the SCL engines. At every SCL
    commit that finds a UCI request aged by two BP builds and a BP request
    waiting, the SCL build is taken right after the build in progress and
    the other engine's SCL build raised before it, ahead of both, unless
    four SCL builds have aged the UCI request meanwhile. At least one such
    commit must be seen."""

    bursts = 14
    burst_groups = 5
    uci_offsets = tuple(range(0, 400, 30))
    uci_cases = ((20, 100, 7), (40, 120, 7), (12, 64, 6))
    need_aged = True

    async def uci_at(self, cycle, job):
        while self.env.monitor.cycle < cycle:
            await self.env.cycles(1)
        await self.put(RING_NP, job)

    async def feed_hp(self):
        fw, env = self.fw, self.env
        for number in range(self.bursts):
            await fw.wait_records(60_000)
            offset = self.uci_offsets[number % len(self.uci_offsets)]
            A, E, log2n = self.uci_cases[number % len(self.uci_cases)]
            uci_job = self.uci_job(A, E, log2n)
            uci_job.label = f"U{number}, A{A} E{E}"
            burst = []
            for index in range(self.burst_groups):
                burst.append(self.short_bp(f"BP on {number}.{index}"))
                burst += [self.jobs.dci(40, 64, log2n=6, list_log2=0, es_n0_db=3.0,
                                        label=f"BP off {number}.{index}.{second}")
                          for second in range(2)]
            uci = cocotb.start_soon(self.uci_at(env.monitor.cycle + offset, uci_job))
            async with self.publishing:
                for job in burst:
                    await fw.wait_space(RING_HP, 1)
                    fw.stage(RING_HP, job)
                await fw.publish(RING_HP)
            await uci

    async def feed_np(self):
        return

    def check_order(self):
        super().check_order()
        order = self.order
        seen = {SCL0: 0, SCL1: 0}
        for build in order.builds:
            if build.target not in SCL_TARGETS or build.raised is None:
                continue
            raised = build.raised
            aged = [uci for uci in order.waiting(raised, (D.CC_TARGET_UCI,), 1)
                    if order.bp_taken_between(uci.raised, raised) >= AGED_BP_BUILDS]
            if not aged or not self.bp_waiting(order, raised):
                continue
            engine = SCL_TARGETS.index(build.target)
            seen[engine] += 1
            # a UCI build may go first only once four SCL builds have aged it
            wait = order.wait_of(build)
            ahead = [passed for passed in wait.passed
                     if passed.target == D.CC_TARGET_BP
                     or (passed.target == D.CC_TARGET_UCI
                         and not order.aged(passed, passed.taken)[0])]
            if ahead:
                raise AssertionError(f"{build.name} commit at {raised} with the UCI request of "
                                     f"{aged[0].raised} aged and a BP request waiting: taken "
                                     f"at {build.taken}; builds "
                                     f"{order.sequence_text(raised - BUILD_CYCLES, build.taken)}")
            self.logger.info(f"{build.name} commit at {raised} beside an aged UCI request and "
                             f"a BP request: taken at {build.taken} after "
                             f"{order.sequence_text(raised - BUILD_CYCLES, build.taken)}")
        print(f"SCL build before an aged UCI request: {seen[SCL0]} commits on SCL0, "
              f"{seen[SCL1]} on SCL1", flush=True)
        if not seen[SCL0] + seen[SCL1]:
            raise AssertionError("no SCL commit met an aged UCI request and a waiting BP "
                                 "request")

    @staticmethod
    def bp_waiting(order, cycle):
        """A BP request offered by `cycle` and taken after it."""
        offers = [span for span in order.probe.builds
                  if span.kind == D.CC_TARGET_BP and span.first <= cycle]
        if not offers:
            return False
        taken = next((build.taken for build in order.builds
                      if build.target == D.CC_TARGET_BP and build.taken >= offers[-1].first),
                     None)
        return taken is None or taken > cycle


# ===========================================================================
# Decode beside queued UCI jobs
# ===========================================================================
class UciQueueStall(UciWaitLoad):
    """The long load with the UCI jobs published all at once, so that UCI
    jobs wait on the normal ring while the encoder is busy. High-priority
    jobs are committed first, so BP and the SCL engines must keep taking
    the waiting DCI candidates: no span of more than IDLE_LIMIT cycles may
    pass with BP and both SCL engines idle while a published DCI candidate
    has no record."""

    one_uci_at_a_time = False
    # the stall below keeps the decode builds away from the UCI requests
    require_decode_waits = False


@cocotb.test()
async def uci_wait_reset_watchdog(dut):
    await run(UciWaitLoad)


@cocotb.test()
async def uci_wait_tight_watchdog(dut):
    await run(UciWaitTightWatchdog)


@cocotb.test()
async def uci_wait_short_scl_jobs(dut):
    await run(UciWaitShortScl)


@cocotb.test()
async def scl_build_before_aged_uci(dut):
    await run(SclBeforeAgedUci)


@cocotb.test()
async def decode_beside_queued_uci(dut):
    await run(UciQueueStall)
