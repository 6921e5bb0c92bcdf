# ---------------------------------------------------------------------------
# engine_probes.py : store, engine and cache probes inside the top
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, First, RisingEdge, ValueChange

CACHE_RAM = ("u_cmd", "u_cache", "u_ram")
CACHE_MACRO = ("g_fakeram7_64x256", "g_column")


def _bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def _word(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


@dataclass
class SclJob:
    slot: int
    accepted: int
    result: int = None
    result_taken: int = None


@dataclass
class BpJob:
    slot: int
    accepted: int
    result: int = None


@dataclass
class EngineProbe:
    """Cycle stamps of the channel store's write port and of both engines'
    job and result handshakes, sampled at every rising edge of clk."""

    dut: object
    cycle: int = 0
    store_writes: dict = field(default_factory=dict)
    scl_jobs: list = field(default_factory=list)
    bp_jobs: list = field(default_factory=list)

    def __post_init__(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            if _bit(dut.rst_n) == 0:
                for job in self.scl_jobs:
                    if job.result_taken is None:
                        job.result_taken = -1
                continue

            # store rows
            if _bit(dut.st_wr_valid) and _bit(dut.st_wr_ready):
                slot = _word(dut.st_wr_slot)
                self.store_writes.setdefault(slot, []).append(self.cycle)

            # SCL handshakes; a result belongs to the oldest job not yet answered
            waiting = [job for job in self.scl_jobs if job.result_taken is None]
            if waiting and _bit(dut.scl_res_valid):
                job = waiting[0]
                if job.result is None:
                    job.result = self.cycle
                if _bit(dut.scl_res_ready):
                    job.result_taken = self.cycle
            if _bit(dut.scl_job_valid) and _bit(dut.scl_job_ready):
                self.scl_jobs.append(SclJob(slot=_word(dut.scl_job_slot), accepted=self.cycle))

            # BP handshakes
            if self.bp_jobs:
                job = self.bp_jobs[-1]
                if job.result is None and _bit(dut.bp_res_valid):
                    job.result = self.cycle
            if _bit(dut.bp_job_valid) and _bit(dut.bp_job_ready):
                self.bp_jobs.append(BpJob(slot=_word(dut.bp_job_slot), accepted=self.cycle))

    def last_store_write(self, slot, before):
        """Cycle of the last row written to `slot` before cycle `before`."""
        rows = [cycle for cycle in self.store_writes.get(slot, []) if cycle < before]
        return rows[-1] if rows else None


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
# SCL list capacity
# ===========================================================================
CAPACITY_PATH = ("u_scl", "u_list", "capacity_reg")
BP_TERM_PATH = ("u_bp", "u_term")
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


@dataclass
class CapacityJob:
    """One SCL job: its list size, the capacity values the list held from the
    previous result to its own (repeats dropped), and its end."""

    list_size: int
    accepted: int
    values: list = field(default_factory=list)
    final: int = None
    status: int = None
    result: int = None


class CapacityWatch:
    """SCL jobs with the list capacity at their result.

    The capacity register is followed on its value changes, and the job and
    result handshakes of the SCL port are sampled at every rising edge while
    a valid is high, so an idle engine costs no samples. `listeners` are
    called with each job once its result is offered.
    """

    def __init__(self, dut):
        self.dut = dut
        self.capacity = find_handle(dut, CAPACITY_PATH)
        self.ports = [find_handle(dut, (name,)) for name in (
            "scl_job_valid", "scl_job_ready", "scl_job_list_log2", "scl_res_valid",
            "scl_res_status")]
        self.available = self.capacity is not None and None not in self.ports
        self.jobs = []
        self.listeners = []
        self.cycle = 0
        self.changes = []
        if self.available:
            if self.current() is not None:
                self.changes.append(self.current())
            self.tasks = [cocotb.start_soon(self._handshakes()),
                          cocotb.start_soon(self._changes())]

    def current(self):
        return _word(self.capacity)

    async def _changes(self):
        while True:
            await ValueChange(self.capacity)
            value = _word(self.capacity)
            if value is not None and (not self.changes or self.changes[-1] != value):
                self.changes.append(value)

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
                continue

            # a result belongs to the oldest job without one
            if open_jobs and _bit(res_valid) and open_jobs[0].final is None:
                job = open_jobs.pop(0)
                job.final = self.current()
                job.status = _word(res_status)
                job.result = self.cycle
                job.values = self.changes[:]
                self.changes = [job.final]
                for listener in self.listeners:
                    listener(job)
            if _bit(job_valid) and _bit(job_ready):
                job = CapacityJob(list_size=1 << (_word(list_log2) or 0), accepted=self.cycle)
                open_jobs.append(job)
                self.jobs.append(job)


# ===========================================================================
# BP iteration trace
# ===========================================================================
@dataclass(frozen=True)
class TraceBeat:
    iteration: int
    g_pass: int
    crc_pass: int
    flips: int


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
            beat = TraceBeat(iteration=_word(iteration), g_pass=_bit(g_pass),
                             crc_pass=_word(crc_pass), flips=_word(flips))
            if beat.iteration == 1 or not self.passes:
                self.passes.append([])
            self.passes[-1].append(beat)
            for listener in self.listeners:
                listener(beat)
