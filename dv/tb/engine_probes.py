# ---------------------------------------------------------------------------
# engine_probes.py : store, engine and cache probes inside the top
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import cocotb
from cocotb.handle import HierarchyObject
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, ValueChange

from .defs import D

CACHE_RAM = ("u_cmd", "u_cache", "u_ram")
CACHE_MACRO = ("g_fakeram7_64x256", "g_column")


def _bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def _word(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


SCL_INSTANCES = ("u_scl", "u_scl1")
SCL_NAMES = ("SCL0", "SCL1")
SCHEDULER = "u_bsched"
UCI_REQUEST = "uci_cc_req_valid"
UCI_REQUEST_READY = "uci_cc_req_ready"
TABLE_TARGET = "tbl_target"
CC_READY = "cc_req_ready"
# table writes of one build may pause for this many cycles
TABLE_GAP = 4


def _lane(signal, lane, width):
    """Lane `lane` of a flat bus, or None when it holds an x or z bit; the
    other lanes may be unknown while their engine is idle."""
    text = str(signal.value)
    bits = text[len(text) - (lane + 1) * width:len(text) - lane * width]
    return int(bits, 2) if bits and set(bits) <= {"0", "1"} else None


@dataclass
class SclJob:
    slot: int
    accepted: int
    engine: int = 0
    result: int = None
    result_taken: int = None
    status: int = None


@dataclass
class BpJob:
    slot: int
    accepted: int
    result: int = None
    result_taken: int = None
    status: int = None


@dataclass
class Span:
    """Cycles first to last in which a request was held."""

    first: int
    last: int
    kind: int = 0


@dataclass
class EngineProbe:
    """Cycle stamps of the channel store's write port, of the job and result
    handshakes of BP and of each SCL engine (the scheduler's lanes, lane e
    being engine e), of each SCL engine's store loader, of the watchdog
    expiries per SCL engine, of the code-construction requests with the
    cycle in which each was taken, and of every table write's target,
    sampled at every rising edge of clk."""

    dut: object
    monitor: object = None
    cycle: int = 0
    store_writes: dict = field(default_factory=dict)
    scl_jobs: list = field(default_factory=list)
    bp_jobs: list = field(default_factory=list)
    loads: tuple = field(default_factory=lambda: ([], []))
    expiries: list = field(default_factory=lambda: [0, 0])
    builds: list = field(default_factory=list)
    uci_builds: list = field(default_factory=list)
    tables: list = field(default_factory=list)
    # (cycle, slot) of every rate-recovery start, the start of a slot's use
    allocations: list = field(default_factory=list)
    # (cycle, CC_TARGET_*) of every request that code construction took, in order
    takes: list = field(default_factory=list)
    # (cycle, CC_TARGET_*) of every table write
    table_log: list = field(default_factory=list)

    def __post_init__(self):
        dut = self.dut
        # stamps in the port monitor's cycles when it is given
        if self.monitor is not None:
            self.cycle = self.monitor.cycle
        self.scheduler = getattr(dut, SCHEDULER)
        self.engines = [getattr(dut, name) for name in SCL_INSTANCES]
        self.uci_requester = find_port(dut, UCI_REQUEST)
        self.uci_taker = find_port(dut, UCI_REQUEST_READY)
        self.table_writer = find_instance(dut, TABLE_TARGET, CC_READY)
        self.task = cocotb.start_soon(self._run())

    def jobs_of(self, engine):
        return [job for job in self.scl_jobs if job.engine == engine]

    @staticmethod
    def _extend(spans, cycle, kind=0, gap=0):
        for span in reversed(spans[-4:]):
            if span.kind == kind and span.last >= cycle - 1 - gap:
                span.last = cycle
                return
        spans.append(Span(cycle, cycle, kind))

    async def _run(self):
        dut = self.dut
        scheduler = self.scheduler
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if _bit(dut.rst_n) == 0:
                for job in self.scl_jobs:
                    if job.result_taken is None:
                        job.result_taken = -1
                continue

            # store rows
            if _bit(dut.st_wr_valid) and _bit(dut.st_wr_ready):
                slot = _word(dut.st_wr_slot)
                self.store_writes.setdefault(slot, []).append(cycle)

            # SCL handshakes; a result belongs to the engine's oldest job not yet answered
            for engine in (0, 1):
                waiting = [job for job in self.scl_jobs
                           if job.engine == engine and job.result_taken is None]
                if waiting and _lane(scheduler.scl_res_valid, engine, 1):
                    job = waiting[0]
                    if job.result is None:
                        job.result = cycle
                        job.status = _lane(scheduler.scl_res_status, engine, 8)
                    if _lane(scheduler.scl_res_ready, engine, 1):
                        job.result_taken = cycle
                if _lane(scheduler.scl_job_valid, engine, 1) and \
                        _lane(scheduler.scl_job_ready, engine, 1):
                    slot = _lane(scheduler.scl_job_slot, engine, D.SLOT_W)
                    if slot is None:
                        raise AssertionError(f"cycle {cycle}: {SCL_NAMES[engine]} took a job "
                                             "with an unknown slot")
                    self.scl_jobs.append(SclJob(slot=slot, accepted=cycle, engine=engine))
                if _lane(scheduler.scl_wdog_pulse, engine, 1):
                    self.expiries[engine] += 1
                if _bit(self.engines[engine].ld_req_valid):
                    self._extend(self.loads[engine], cycle)

            # BP handshakes; a result belongs to the oldest job not yet answered
            waiting = [job for job in self.bp_jobs if job.result_taken is None]
            if waiting and _bit(scheduler.bp_res_valid):
                job = waiting[0]
                if job.result is None:
                    job.result = cycle
                    job.status = _word(scheduler.bp_res_status)
                if _bit(scheduler.bp_res_ready):
                    job.result_taken = cycle
            if _bit(scheduler.bp_job_valid) and _bit(scheduler.bp_job_ready):
                self.bp_jobs.append(BpJob(slot=_word(scheduler.bp_job_slot), accepted=cycle))

            # store slots taken by rate recovery
            if _bit(scheduler.rr_start_valid) and _bit(scheduler.rr_start_ready):
                self.allocations.append((cycle, _word(scheduler.rr_start_slot)))

            # table builds waiting for code construction
            if _bit(scheduler.cc_req_valid):
                self._extend(self.builds, cycle, _word(scheduler.cc_req_target))
                if _bit(scheduler.cc_req_ready):
                    self.takes.append((cycle, _word(scheduler.cc_req_target)))
            if self.uci_requester is not None and _bit(self.uci_requester):
                self._extend(self.uci_builds, cycle)
                if self.uci_taker is not None and _bit(self.uci_taker):
                    self.takes.append((cycle, D.CC_TARGET_UCI))
            if self.table_writer is not None and _bit(self.table_writer.tbl_valid):
                target = _word(self.table_writer.tbl_target)
                self._extend(self.tables, cycle, target, TABLE_GAP)
                self.table_log.append((cycle, target))

    def slot_occupancy(self, first, last):
        """(cycles of [first, last] with every store slot held, most slots held).

        A slot is taken at its rate-recovery start and given back by a BP
        result that resolves its job or ends it (any status but a miss) or
        by the SCL result of its job, which is how the scheduler frees it
        when no read error or all-zero slot ends a job first.
        """
        events = [(cycle, 1, slot) for cycle, slot in self.allocations]
        events += [(job.result_taken, -1, job.slot) for job in self.bp_jobs
                   if job.result_taken not in (None, -1) and job.status != D.ST_NOT_FOUND]
        events += [(job.result_taken, -1, job.slot) for job in self.scl_jobs
                   if job.result_taken not in (None, -1)]
        held = set()
        full = 0
        most = 0
        previous = first
        for cycle, change, slot in sorted(events, key=lambda event: (event[0], event[1])):
            if len(held) == D.SLOTS and cycle > first:
                full += max(0, min(cycle, last + 1) - max(previous, first))
            previous = cycle
            if change > 0:
                if slot in held:
                    raise AssertionError(f"cycle {cycle}: rate recovery started in slot {slot}, "
                                         "which a job still holds")
                held.add(slot)
            else:
                held.discard(slot)
            if first <= cycle <= last:
                most = max(most, len(held))
        return full, most

    def last_store_write(self, slot, before):
        """Cycle of the last row written to `slot` before cycle `before`."""
        rows = [cycle for cycle in self.store_writes.get(slot, []) if cycle < before]
        return rows[-1] if rows else None

    def first_store_write(self, slot, after):
        """Cycle of the first row written to `slot` after cycle `after`."""
        rows = [cycle for cycle in self.store_writes.get(slot, []) if cycle > after]
        return rows[0] if rows else None

    def loading(self, engine, first, last):
        """Cycles of [first, last] in which `engine` requested store rows."""
        return sum(max(0, min(last, span.last) - max(first, span.first) + 1)
                   for span in self.loads[engine])

    def outstanding(self, target, cycle):
        """True when a table build for `target` (CC_TARGET_*) was requested
        by cycle `cycle` and its table writes had not ended before it."""
        requests = self.uci_builds if target == D.CC_TARGET_UCI else \
            [span for span in self.builds if span.kind == target]
        for request in requests:
            if request.first > cycle:
                continue
            writes = next((span for span in self.tables
                           if span.kind == target and span.last >= request.first), None)
            if writes is None or writes.last >= cycle:
                return True
        return False

    def table_writes(self, target, after):
        """First span of table writes for `target` that ends after `after`."""
        return next((span for span in self.tables if span.kind == target and span.last > after),
                    None)


def find_instance(dut, name, *others):
    """The first instance directly inside the top that has a port `name` and
    every port of `others`."""
    for child in dut:
        if all(getattr(child, port, None) is not None for port in (name,) + others):
            return child
    return None


def find_port(dut, name):
    """The signal `name` of the first instance directly inside the top that
    has a port of that name, or None."""
    instance = find_instance(dut, name)
    return None if instance is None else getattr(instance, name)


# ===========================================================================
# SCL commits
# ===========================================================================
COMMIT_KINDS = ("only engine", "idle over busy", "earlier start", "tie to SCL0")
COMMIT_TIE = 3
CHECK_DELAY = 16


class CommitWatch:
    """Commits of SCL jobs to an engine, from the scheduler's
    scl_commit_pulse (lane e for engine e) and scl_commit_kind. Each commit
    goes to the cover points and is checked against SCL_EN once the APB
    writes around it are known: a commit goes only to an enabled engine, and
    a tie only to SCL0."""

    def __init__(self, dut, monitor, scoreboard, sample):
        scheduler = getattr(dut, SCHEDULER)
        self.dut = dut
        self.pulse = scheduler.scl_commit_pulse
        self.kind = scheduler.scl_commit_kind
        self.monitor = monitor
        self.scoreboard = scoreboard
        self.sample = sample
        self.commits = []
        self.checked = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            if not _word(self.pulse):
                await self.pulse.value_change
            while True:
                await clock_edge
                pulse = _word(self.pulse)
                if pulse is None:
                    if _bit(self.dut.rst_n):
                        raise AssertionError(f"cycle {self.monitor.cycle}: scl_commit_pulse "
                                             "unknown")
                    continue
                if not pulse:
                    break
                if not _bit(self.dut.rst_n):
                    continue
                kind = _word(self.kind)
                for engine in (0, 1):
                    if pulse >> engine & 1:
                        self.commits.append((self.monitor.cycle, engine, kind))
                        self.sample(engine, kind)
                self.check(self.monitor.cycle - CHECK_DELAY)

    def check(self, before=None):
        """Checks the commits up to cycle `before` (every commit for None)."""
        board = self.scoreboard
        board._catch_up_enables()
        while self.checked < len(self.commits):
            cycle, engine, kind = self.commits[self.checked]
            if before is not None and cycle > before:
                return
            self.checked += 1
            allowed = board.enables.engines_between(cycle, cycle)
            if D.ENG_SCL + engine not in allowed:
                raise AssertionError(f"cycle {cycle}: SCL job committed to {SCL_NAMES[engine]} "
                                     f"while SCL_EN enables only ENGINE {sorted(allowed)}")
            if kind is None or (kind == COMMIT_TIE and engine != 0):
                raise AssertionError(f"cycle {cycle}: commit to {SCL_NAMES[engine]} with "
                                     f"scl_commit_kind {kind}")

    def count(self, engine, first=0, last=None):
        return sum(1 for cycle, lane, _ in self.commits
                   if lane == engine and cycle >= first and (last is None or cycle <= last))


# ===========================================================================
# Outcome cache
# ===========================================================================
def cache_ram(dut):
    handle = dut
    for name in CACHE_RAM:
        handle = getattr(handle, name)
    return handle


def cache_macro(dut):
    block, column = CACHE_MACRO
    return getattr(getattr(cache_ram(dut), block), column)[0].u_macro


class CacheWatch:
    """Entries written to the outcome cache, in order, and an optional
    upset of the next entry written: the listed code-word bits are inverted
    in the macro's array right after the write, before any read of it."""

    def __init__(self, dut):
        self.dut = dut
        self.writes = []
        self.reads = []
        self.upset_bits = None
        self.upsets = []
        self.task = cocotb.start_soon(self._run())

    def upset_next_write(self, bits):
        self.upset_bits = tuple(bits)

    async def _run(self):
        dut = self.dut
        ram = cache_ram(dut)
        while True:
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if _bit(dut.rst_n) == 0 or not _bit(ram.ce):
                continue
            entry = _word(ram.addr)
            if not _bit(ram.we):
                self.reads.append(entry)
                continue
            self.writes.append(entry)
            if self.upset_bits is None:
                continue

            # the write lands at the next rising edge
            bits, self.upset_bits = self.upset_bits, None
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            cell = cache_macro(dut).mem[entry]
            word = int(cell.value)
            for bit in bits:
                word ^= 1 << bit
            cell.value = word
            self.upsets.append(entry)


# ===========================================================================
# SCL dead marks
# ===========================================================================
SCL_INSTANCES = ("u_scl", "u_scl1")
DEAD_PATH = ("u_list", "dead_reg")
CHECK_PATH = ("u_track", "kill_valid")
BP_TERM_PATH = ("u_bp", "u_term")
BP_ATTEMPT_PATH = ("u_bp", "trace_attempt")
DECIDED_STATUS = (0x00, 0x01)


def find_handle(dut, path):
    """The handle at `path` below `dut`, or None when the build has no such object."""
    handle = dut
    for name in path:
        try:
            handle = getattr(handle, name)
        except AttributeError:
            return None
    return handle


def _count(signal):
    value = _word(signal)
    return None if value is None else bin(value).count("1")


@dataclass
class DeadJob:
    """One SCL job: its list size, the dead paths after each leaf check that
    killed a path, and the dead paths at its result."""

    list_size: int
    accepted: int
    kills: list = field(default_factory=list)
    final: int = None
    status: int = None
    result: int = None


class DeadWatch:
    """SCL jobs of one engine with the number of dead paths in the list.

    The dead marks (one bit a slot, never on a free slot) are read in the
    cycle of each leaf check and after it, and a rise between the two is a
    kill. The job and result handshakes of the engine's own ports are sampled
    at every rising edge while a valid is high, so an idle engine costs no
    samples. `listeners` are called with each job once its result is offered.
    """

    def __init__(self, dut, instance=SCL_INSTANCES[0]):
        self.dut = dut
        engine = find_handle(dut, (instance,))
        self.dead = find_handle(engine, DEAD_PATH) if engine is not None else None
        self.check = find_handle(engine, CHECK_PATH) if engine is not None else None
        self.ports = [find_handle(engine, (name,)) if engine is not None else None
                      for name in ("job_valid", "job_ready", "job_list_log2", "res_valid",
                                   "res_status")]
        self.available = None not in [self.dead, self.check] + self.ports
        self.jobs = []
        self.listeners = []
        self.cycle = 0
        self.kills = []
        if self.available:
            self.tasks = [cocotb.start_soon(self._handshakes()),
                          cocotb.start_soon(self._checks())]

    def current(self):
        return _count(self.dead)

    async def _checks(self):
        dut = self.dut
        while True:
            await RisingEdge(self.check)
            await ReadOnly()
            before = self.current()
            await RisingEdge(dut.clk)
            await ReadOnly()
            after = self.current()
            if _bit(dut.rst_n) and before is not None and after is not None and after > before:
                self.kills.append(after)

    async def _handshakes(self):
        dut = self.dut
        job_valid, job_ready, list_log2, res_valid, res_status = self.ports
        edge = RisingEdge(dut.clk)
        wake = First(RisingEdge(job_valid), RisingEdge(res_valid), FallingEdge(dut.rst_n))
        open_jobs = []
        while True:
            if not (_bit(job_valid) or _bit(res_valid)):
                await wake
            await edge
            self.cycle += 1
            if _bit(dut.rst_n) == 0:
                open_jobs.clear()
                self.kills.clear()
                continue

            # a result belongs to the oldest job without one
            if open_jobs and _bit(res_valid) and open_jobs[0].final is None:
                job = open_jobs.pop(0)
                job.final = self.current()
                job.status = _word(res_status)
                job.result = self.cycle
                job.kills = self.kills[:]
                self.kills.clear()
                for listener in self.listeners:
                    listener(job)
            if _bit(job_valid) and _bit(job_ready):
                job = DeadJob(list_size=1 << (_word(list_log2) or 0), accepted=self.cycle)
                open_jobs.append(job)
                self.jobs.append(job)
                self.kills.clear()


# ===========================================================================
# BP iteration trace
# ===========================================================================
@dataclass(frozen=True)
class TraceBeat:
    iteration: int
    g_pass: int
    crc_pass: int
    flips: int
    # attempt of the list mode, None in a build without trace_attempt
    attempt: int = None


class BpTraceWatch:
    """Every beat of the BP engine's iteration trace, in order; a beat with
    iteration 1 starts a new pass."""

    def __init__(self, dut):
        self.dut = dut
        term = find_handle(dut, BP_TERM_PATH)
        names = ("trace_valid", "trace_iter", "trace_g_pass", "trace_crc_pass", "trace_flips")
        self.signals = [find_handle(term, (name,)) if term is not None else None
                        for name in names]
        self.available = None not in self.signals
        self.attempt = find_handle(term, ("trace_attempt",)) if term is not None else None
        if self.attempt is None:
            self.attempt = find_handle(dut, BP_ATTEMPT_PATH)
        self.passes = []
        self.listeners = []
        if self.available:
            self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        valid, iteration, g_pass, crc_pass, flips = self.signals
        edge = RisingEdge(dut.clk)
        while True:
            if not _bit(valid):
                await RisingEdge(valid)
            await edge
            if _bit(dut.rst_n) == 0 or not _bit(valid):
                continue
            attempt = _word(self.attempt) if self.attempt is not None else None
            beat = TraceBeat(iteration=_word(iteration), g_pass=_bit(g_pass),
                             crc_pass=_word(crc_pass), flips=_word(flips), attempt=attempt)
            if beat.iteration == 1 or not self.passes:
                self.passes.append([])
            self.passes[-1].append(beat)
            for listener in self.listeners:
                listener(beat)


# ===========================================================================
# Channel store upsets
# ===========================================================================
STORE_PORTS = ("ld_req_valid", "inject_arm")
STORE_MACRO = "g_fakeram_256x128"
STORE_SEARCH_DEPTH = 3
ROWS_PER_SLOT = 32


def _children(handle):
    """Instances and generate blocks directly below `handle`; signals are left
    alone, because iterating one walks its bits."""
    if not isinstance(handle, HierarchyObject):
        return []
    return [child for child in handle if isinstance(child, HierarchyObject)]


def _find_named(handle, name, depth):
    found = getattr(handle, name, None)
    if found is not None:
        return found
    if depth == 0:
        return None
    for child in _children(handle):
        found = _find_named(child, name, depth - 1)
        if found is not None:
            return found
    return None


def store_macro(dut):
    """The array model of the channel store's macro column 0."""
    store = next((child for child in _children(dut)
                  if all(getattr(child, port, None) is not None for port in STORE_PORTS)), None)
    if store is None:
        raise AssertionError("no channel store instance (ports ld_req_valid and inject_arm) "
                             "inside the top")
    block = _find_named(store, STORE_MACRO, STORE_SEARCH_DEPTH)
    if block is None:
        raise AssertionError(f"no {STORE_MACRO} block below the channel store")
    return block.g_column[0].u_macro


def upset_store_row(dut, slot, row, bits=(3, 60)):
    """Inverts code-word bits of one stored row in the macro's array.

    ECC_INJECT flips bits of a row when it is written, so an error that only a
    later load of a slot meets, after the first loads read it clean, is placed
    in the array between the loads.
    """
    cell = store_macro(dut).mem[slot * ROWS_PER_SLOT + row]
    word = int(cell.value)
    for bit in bits:
        word ^= 1 << bit
    cell.value = word
