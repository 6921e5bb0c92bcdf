# ---------------------------------------------------------------------------
# ratercv_env.py : DMA and store models for the rate-recovery testbench
# ---------------------------------------------------------------------------
"""Models around tmg_ratercv and the scoreboard against tmg_model.ratercv."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from tmg_model import ratercv as model
from tmg_model.construct import rate_matching_mode, subblock_indices
from tmg_model.ratematch import buffer_positions

PERIOD_NS = 2
BEAT_BYTES = 16
ROW_LLRS = 16
LLR_BITS = 6
RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3


def signed6(value):
    return value - 64 if value & 0x20 else value


def row_llrs(data):
    return [signed6((data >> (LLR_BITS * lane)) & 0x3F) for lane in range(ROW_LLRS)]


# ---------------------------------------------------------------------------
# Job description
# ---------------------------------------------------------------------------
@dataclass
class Job:
    slot: int
    log2n: int
    e: int
    k: int
    primary: np.ndarray
    in_addr: int
    linked: np.ndarray = None
    link_addr: int = 0
    primary_err: int = RESP_OKAY
    link_err: int = RESP_OKAY
    quant: int = 0
    target: int = model.TARGET_RESET

    @property
    def n(self):
        return 1 << self.log2n

    @property
    def mode(self):
        return rate_matching_mode(self.k, self.e, self.n)

    def recover(self):
        """(slot LLRs, empty, shift) of the model."""
        return model.recover(self.primary, self.k, self.n, self.linked, quant=self.quant,
                             target=self.target, with_shift=True)

    def received_nonzero(self):
        """Nonzero slot LLRs at the positions that the rate matching sends."""
        llr, _, _ = self.recover()
        received = np.unique(subblock_indices(self.n)[buffer_positions(self.k, self.e, self.n)])
        return int(np.count_nonzero(llr[received]))

    def expected(self):
        """(err, slot LLRs or None, empty) from the model.

        The model's empty flag is also checked against the rule of the
        specification, fewer than K nonzero LLRs at positions that are
        neither punctured nor shortened, counted here on the slot.
        """
        for err in (self.primary_err, self.link_err if self.linked is not None else RESP_OKAY):
            if err != RESP_OKAY:
                return err, None, None
        llr, empty, _ = self.recover()
        assert bool(empty) == (self.received_nonzero() < self.k), "model empty flag off the rule"
        return RESP_OKAY, [int(value) for value in llr], bool(empty)

    def expected_shift(self):
        """Q_SHIFT of the done: the model's shift, 0 after a read error."""
        if self.expected()[0] != RESP_OKAY:
            return 0
        return int(self.recover()[2])


@dataclass
class Done:
    slot: int
    err: int
    empty: int
    shift: int
    cycle: int


# ---------------------------------------------------------------------------
# Testbench
# ---------------------------------------------------------------------------
class RateRecoveryBench:
    """Drives starts, serves the LLR read client and takes store rows."""

    def __init__(self, dut, rng, rsp_stall=0.0, req_stall=0.0, store_stall=0.0,
                 done_stall=0.0, max_latency=6, budget=400_000):
        self.dut = dut
        self.rng = rng
        self.rsp_stall = rsp_stall
        self.req_stall = req_stall
        self.store_stall = store_stall
        self.done_stall = done_stall
        self.max_latency = max_latency
        self.budget = budget
        self.cycle = 0
        self.buffers = {}
        self.errors = {}
        self.requests = []
        self.beats = deque()
        self.beats_taken = 0
        self.rows = []
        self.last_beat_cycle = None
        self.dones = deque()
        self.in_reset = True

    async def start(self):
        dut = self.dut
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.rr_start_valid.value = 0
        dut.rr_start_slot.value = 0
        dut.rr_start_in_addr.value = 0
        dut.rr_start_link.value = 0
        dut.rr_start_link_addr.value = 0
        dut.rr_start_e.value = 0
        dut.rr_start_log2n.value = 0
        dut.rr_start_k.value = 0
        dut.rr_start_quant.value = 0
        dut.quant_m.value = model.TARGET_RESET
        dut.rr_done_ready.value = 0
        dut.llr_rd_req_ready.value = 0
        dut.llr_rd_rsp_valid.value = 0
        dut.llr_rd_rsp_data.value = 0
        dut.llr_rd_rsp_last.value = 0
        dut.llr_rd_rsp_err.value = 0
        dut.st_wr_ready.value = 0
        from cocotb import start_soon
        start_soon(self._clock_loop())
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # The memory and interconnect share the reset, so nothing in flight
        # survives it.
        self.beats.clear()
        self.dones.clear()
        self.in_reset = False

    # -----------------------------------------------------------------------
    # Per-cycle models
    # -----------------------------------------------------------------------
    async def _clock_loop(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            reset = not int(dut.rst_n.value)

            # Handshakes of the edge, sampled with pre-edge values
            if not reset:
                if int(dut.llr_rd_req_valid.value) and int(dut.llr_rd_req_ready.value):
                    self._accept_request(int(dut.llr_rd_req_addr.value),
                                         int(dut.llr_rd_req_bytes.value))
                if int(dut.llr_rd_rsp_valid.value) and int(dut.llr_rd_rsp_ready.value):
                    self.beats.popleft()
                    self.beats_taken += 1
                    self.last_beat_cycle = self.cycle
                if int(dut.st_wr_valid.value) and int(dut.st_wr_ready.value):
                    self.rows.append((int(dut.st_wr_slot.value), int(dut.st_wr_row.value),
                                      int(dut.st_wr_data.value), self.cycle))
                if int(dut.rr_done_valid.value) and int(dut.rr_done_ready.value):
                    shift = int(dut.rr_done_q_shift.value)
                    self.dones.append(Done(int(dut.rr_done_slot.value),
                                           int(dut.rr_done_err.value),
                                           int(dut.rr_done_all_zero.value),
                                           shift - 16 if shift & 8 else shift, self.cycle))
            else:
                self.beats.clear()

            # Outputs of the models for the next cycle
            dut.llr_rd_req_ready.value = int(rng.random() >= self.req_stall)
            dut.st_wr_ready.value = int(rng.random() >= self.store_stall)
            dut.rr_done_ready.value = int(rng.random() >= self.done_stall)
            ready_beat = self.beats and self.beats[0][0] <= self.cycle
            if ready_beat and rng.random() >= self.rsp_stall:
                _, data, last, err = self.beats[0]
                dut.llr_rd_rsp_valid.value = 1
                dut.llr_rd_rsp_data.value = data
                dut.llr_rd_rsp_last.value = last
                dut.llr_rd_rsp_err.value = err
            else:
                dut.llr_rd_rsp_valid.value = 0
                dut.llr_rd_rsp_data.value = rng.getrandbits(128)
                dut.llr_rd_rsp_last.value = rng.getrandbits(1)
                dut.llr_rd_rsp_err.value = rng.getrandbits(2)

    def _accept_request(self, addr, length):
        self.requests.append((addr, length))
        buffer = self.buffers[addr]
        assert length == len(buffer), f"request of {length} bytes for a buffer of {len(buffer)}"
        raw = bytes(int(value) & 0xFF for value in buffer)
        count = (length + BEAT_BYTES - 1) // BEAT_BYTES
        first = max(self.cycle, self.beats[-1][0] if self.beats else 0)
        first += 1 + self.rng.randrange(self.max_latency + 1)
        for index in range(count):
            chunk = raw[BEAT_BYTES * index:BEAT_BYTES * (index + 1)]
            # bytes past the buffer end are undefined, so they carry noise
            padding = bytes(self.rng.getrandbits(8) for _ in range(BEAT_BYTES - len(chunk)))
            data = int.from_bytes(chunk + padding, "little")
            last = int(index == count - 1)
            # rsp_err is defined only with rsp_last, so other beats carry noise
            err = self.errors.get(addr, RESP_OKAY) if last else self.rng.getrandbits(2)
            self.beats.append((first + index, data, last, err))

    # -----------------------------------------------------------------------
    # Jobs
    # -----------------------------------------------------------------------
    def check_budget(self):
        assert self.cycle < self.budget, f"watchdog: test ran past {self.budget} cycles"

    def place(self, job):
        self.buffers[job.in_addr] = job.primary
        self.errors[job.in_addr] = job.primary_err
        if job.linked is not None:
            self.buffers[job.link_addr] = job.linked
            self.errors[job.link_addr] = job.link_err

    async def issue(self, job, limit=200):
        """Offers the start until it is taken."""
        dut = self.dut
        self.place(job)
        dut.rr_start_valid.value = 1
        dut.rr_start_slot.value = job.slot
        dut.rr_start_in_addr.value = job.in_addr
        dut.rr_start_link.value = int(job.linked is not None)
        dut.rr_start_link_addr.value = job.link_addr
        dut.rr_start_e.value = job.e
        dut.rr_start_log2n.value = job.log2n
        dut.rr_start_k.value = job.k
        dut.rr_start_quant.value = job.quant
        dut.quant_m.value = job.target
        for _ in range(limit):
            await RisingEdge(dut.clk)
            self.check_budget()
            if int(dut.rr_start_valid.value) and int(dut.rr_start_ready.value) and int(dut.rst_n.value):
                dut.rr_start_valid.value = 0
                dut.rr_start_slot.value = self.rng.getrandbits(3)
                dut.rr_start_e.value = self.rng.getrandbits(14)
                dut.rr_start_quant.value = self.rng.getrandbits(1)
                # QUANT_M counts only at the start
                dut.quant_m.value = self.rng.getrandbits(5)
                return
        raise AssertionError(f"watchdog: start not taken within {limit} cycles")

    async def wait_done(self, limit):
        for _ in range(limit):
            if self.dones:
                return self.dones.popleft()
            await RisingEdge(self.dut.clk)
            self.check_budget()
        raise AssertionError(f"watchdog: no done within {limit} cycles")

    def cycle_limit(self, job):
        beats = (job.e + BEAT_BYTES - 1) // BEAT_BYTES * (2 if job.linked is not None else 1)
        rows = job.n // ROW_LLRS
        slowest = 1.0 - max(self.rsp_stall, self.store_stall, self.done_stall, self.req_stall)
        return int((beats + 2 * rows + 2 * self.max_latency + 60) / max(slowest, 0.05)) + 200

    async def run_job(self, job):
        """Runs one job and checks it against the model. Returns the cycles."""
        self.rows.clear()
        self.requests.clear()
        self.beats_taken = 0
        start_cycle = self.cycle
        await self.issue(job)
        done = await self.wait_done(self.cycle_limit(job))
        self.check(job, done)
        return done.cycle - start_cycle

    def check(self, job, done):
        err, llr, empty = job.expected()
        name = (f"N={job.n} E={job.e} K={job.k} link={job.linked is not None} "
                f"quant={job.quant} M={job.target}")

        # Requests and beats
        wanted = [(job.in_addr, job.e)]
        if job.linked is not None:
            wanted.append((job.link_addr, job.e))
        assert self.requests == wanted, f"{name}: requests {self.requests}, expected {wanted}"
        beats = sum((length + BEAT_BYTES - 1) // BEAT_BYTES for _, length in wanted)
        assert self.beats_taken == beats, f"{name}: {self.beats_taken} beats taken of {beats}"
        assert not self.beats, f"{name}: beats left over"

        # Done
        assert done.slot == job.slot, f"{name}: done slot {done.slot}, expected {job.slot}"
        assert done.err == err, f"{name}: done err {done.err}, expected {err}"
        shift = job.expected_shift()
        assert done.shift == shift, f"{name}: done shift {done.shift}, expected {shift}"
        if err != RESP_OKAY:
            assert not self.rows, f"{name}: rows written by a failed job"
            return
        assert done.empty == int(empty), f"{name}: empty flag {done.empty}, expected {empty}"

        # Store rows, each exactly once and before done
        rows = job.n // ROW_LLRS
        seen = {}
        for slot, row, data, cycle in self.rows:
            assert slot == job.slot, f"{name}: row written to slot {slot}"
            assert row < rows, f"{name}: row {row} written, N/16 = {rows}"
            assert row not in seen, f"{name}: row {row} written twice"
            assert cycle <= done.cycle, f"{name}: row {row} written after done"
            seen[row] = data
        assert len(seen) == rows, f"{name}: {len(seen)} rows written of {rows}"
        for row in range(rows):
            got = row_llrs(seen[row])
            want = llr[ROW_LLRS * row:ROW_LLRS * (row + 1)]
            assert got == want, f"{name}: row {row} is {got}, model {want}"


# ---------------------------------------------------------------------------
# Job builders
# ---------------------------------------------------------------------------
def random_llrs(rng, count, low=-128, high=127):
    return np.array([rng.randint(low, high) for _ in range(count)], dtype=np.int64)


def k_for_mode(rng, mode, e, n):
    """A K that gives the wanted mode with E < N."""
    limit = (7 * e) // 16
    if mode == "puncturing":
        assert limit >= 1
        return rng.randint(1, limit)
    return rng.randint(limit + 1, min(e, n))


class AddressPool:
    """Distinct buffer addresses of any byte alignment."""

    def __init__(self, rng):
        self.rng = rng
        self.next = 0x10_0000_0000

    def take(self, length):
        address = self.next + self.rng.randrange(16)
        self.next = (address + length + 0x1000) & ~0xFFF
        return address
