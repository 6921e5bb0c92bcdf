# ---------------------------------------------------------------------------
# engine_probes.py : store, engine and cache probes inside the top
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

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
