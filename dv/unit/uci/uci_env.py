# ---------------------------------------------------------------------------
# uci_env.py : DMA client models and scoreboard for the UCI encoder
# ---------------------------------------------------------------------------
"""Drives UCI jobs into the encoder, serves its payload read client and output
write client, and checks every output image and result against tmg_model.uci.

Every model samples the handshakes at a rising edge with the values from
before it and then drives its outputs for the next cycle.
"""

from collections import deque
from dataclasses import dataclass, field

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from tb.defs import D
from tmg_model import uci as model

PERIOD_NS = 2
BEAT_BYTES = 16
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
READ_STATUS = {RESP_SLVERR: D.ST_ERR_RD_SLVERR, RESP_DECERR: D.ST_ERR_RD_DECERR}
WRITE_STATUS = {RESP_SLVERR: D.ST_ERR_WR_SLVERR, RESP_DECERR: D.ST_ERR_WR_DECERR}
ADDR_MASK = (1 << D.ADDR_W) - 1


def bits_of(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------
@dataclass
class UciJob:
    A: int
    E: int
    log2n: int
    payload: bytes
    in_addr: int
    out_addr: int
    rob: int = 0
    index: int = 0
    read_err: int = RESP_OKAY
    write_err: int = RESP_OKAY
    error_burst: int = -1
    abort_after: int = None
    accepted: int = -1
    result: dict = None
    result_cycle: int = -1
    offered: int = -1
    label: str = ""

    @property
    def plan(self):
        return model.plan(self.A, self.E, self.log2n)

    def expected(self):
        return model.encode_bytes(self.A, self.E, self.log2n, self.payload)

    def pack(self):
        value = D.RING_NP << D.J_RING_LSB
        value |= self.rob << D.J_ROB_LSB
        value |= D.JOB_UCI << D.J_TYPE_LSB
        value |= self.log2n << D.J_LOG2N_LSB
        value |= self.A << D.J_K_LSB
        value |= self.E << D.J_E_LSB
        value |= (self.in_addr & ADDR_MASK) << D.J_IN_ADDR_LSB
        value |= (self.out_addr & ADDR_MASK) << D.J_OUT_ADDR_LSB
        value |= self.index << D.J_INDEX_LSB
        return value

    def __str__(self):
        job = self.plan
        return self.label or (f"A={self.A} E={self.E} N={job.N} C={job.C} {job.mode} "
                              f"in={self.in_addr:#x}")


def unpack_result(value):
    return {
        "ring": bits_of(value, D.Q_RING_LSB, 1),
        "rob": bits_of(value, D.Q_ROB_LSB, D.ROB_W),
        "status": bits_of(value, D.Q_STATUS_LSB, 8),
        "rest": value >> D.Q_FOUND_LSB,
    }


@dataclass
class WriteRequest:
    addr: int
    beats: int
    cycle: int
    data: list = field(default_factory=list)
    response_cycle: int = -1
    end_cycle: int = -1
    err: int = RESP_OKAY
    abandoned: bool = False


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------
class UciBench:
    """Job driver, payload memory, write sink and result monitor."""

    def __init__(self, dut, rng, read_stall=0.0, rsp_stall=0.0, write_stall=0.0,
                 data_stall=0.0, result_stall=0.0, read_latency=(1, 6),
                 write_latency=(1, 6), budget=2_000_000):
        self.dut = dut
        self.rng = rng
        self.read_stall = read_stall
        self.rsp_stall = rsp_stall
        self.write_stall = write_stall
        self.data_stall = data_stall
        self.result_stall = result_stall
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.budget = budget
        self.cycle = 0
        self.in_reset = True
        self.jobs = deque()
        self.current = None
        self.active = []
        self.finished = []
        self.read_requests = []
        self.beats = deque()
        self.writes = []
        self.open_write = None
        self.responses = deque()
        self.memory = {}
        self.wdog_pulses = []
        self.abort = 0
        self.abort_at = None
        self.wdog_limit = 0xFFFFF
        self.read_hold = 0
        self.write_hold = 0
        self.read_age = 0
        self.write_age = 0
        self.read_offers = []
        self.write_offers = []
        self.read_ends = []
        self.busy_seen = 0
        self.reset_cycles = 0
        self.decode_rate = 0.0
        self.decode_request = None
        self.decode_grants = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.job_valid.value = 0
        dut.job_data.value = 0
        dut.res_ready.value = 0
        dut.abort_np.value = 0
        dut.wdog_limit.value = self.wdog_limit
        dut.pay_rd_req_ready.value = 0
        dut.pay_rd_rsp_valid.value = 0
        dut.pay_rd_rsp_data.value = 0
        dut.pay_rd_rsp_last.value = 0
        dut.pay_rd_rsp_err.value = 0
        dut.out_wr_req_ready.value = 0
        dut.out_wr_dat_ready.value = 0
        dut.out_wr_rsp_valid.value = 0
        dut.out_wr_rsp_err.value = 0
        self._drive_decode(None)
        start_soon(self._clock_loop())
        await self.reset(4)

    async def reset(self, cycles):
        """Holds rst_n low; the memory and interconnect share the reset."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.beats.clear()
        self.responses.clear()
        self.open_write = None
        self.decode_request = None
        for request in self.writes:
            if len(request.data) < request.beats or request.response_cycle < 0:
                request.abandoned = True
        self.active.clear()
        self.current = None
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
            assert self.cycle <= self.budget, f"cycle watchdog at {self.cycle}"
            reset = not int(dut.rst_n.value)

            if reset:
                # outputs are registers, so they clear from the second reset cycle
                if self.reset_cycles:
                    self._check_quiet_in_reset()
                self.reset_cycles += 1
                self.beats.clear()
                self.responses.clear()
                self.read_age = 0
                self.write_age = 0
            else:
                self.reset_cycles = 0
                self._sample()

            # Inputs for the next cycle
            scheduled = self.abort_at is not None and self.cycle + 1 >= self.abort_at
            dut.abort_np.value = int(self.abort or scheduled)
            dut.wdog_limit.value = self.wdog_limit
            if self.current is None and self.jobs and not self.in_reset:
                self.current = self.jobs.popleft()
            if self.current is not None:
                dut.job_valid.value = 1
                dut.job_data.value = self.current.pack()
            else:
                dut.job_valid.value = 0
                dut.job_data.value = rng.getrandbits(D.JOB_W)
            if self.decode_request is None and rng.random() < self.decode_rate:
                self.decode_request = self._random_decode()
            self._drive_decode(self.decode_request)
            dut.res_ready.value = int(rng.random() >= self.result_stall)
            if self.read_hold:
                dut.pay_rd_req_ready.value = int(self.read_age >= self.read_hold)
            else:
                dut.pay_rd_req_ready.value = int(rng.random() >= self.read_stall)
            if self.write_hold:
                dut.out_wr_req_ready.value = int(self.write_age >= self.write_hold)
            else:
                dut.out_wr_req_ready.value = int(rng.random() >= self.write_stall)
            dut.out_wr_dat_ready.value = int(rng.random() >= self.data_stall)

            ready_beat = self.beats and self.beats[0][0] <= self.cycle
            if ready_beat and rng.random() >= self.rsp_stall:
                _, data, last, err = self.beats[0]
                dut.pay_rd_rsp_valid.value = 1
                dut.pay_rd_rsp_data.value = data
                dut.pay_rd_rsp_last.value = last
                dut.pay_rd_rsp_err.value = err
            else:
                dut.pay_rd_rsp_valid.value = 0
                dut.pay_rd_rsp_data.value = rng.getrandbits(128)
                dut.pay_rd_rsp_last.value = rng.getrandbits(1)
                dut.pay_rd_rsp_err.value = rng.getrandbits(2)

            # The write response has no ready: one cycle per request, seen in
            # the next cycle
            if self.responses and self.responses[0][0] <= self.cycle:
                _, request = self.responses.popleft()
                dut.out_wr_rsp_valid.value = 1
                dut.out_wr_rsp_err.value = request.err
                request.response_cycle = self.cycle + 1
            else:
                dut.out_wr_rsp_valid.value = 0
                dut.out_wr_rsp_err.value = rng.getrandbits(2)

    def _random_decode(self):
        """A DCI table request for the SCL or BP target."""
        rng = self.rng
        k = rng.randint(36, 164)
        log2n = rng.randint(max(6, (k - 1).bit_length()), 9)
        e = rng.randint(k, 8192)
        return (rng.randint(0, 1), D.JOB_DCI, log2n, k, e)

    def _drive_decode(self, request):
        dut = self.dut
        dut.sched_req_valid.value = int(request is not None)
        target, job_type, log2n, k, e = request or (0, 0, 0, 0, 0)
        dut.sched_req_target.value = target
        dut.sched_req_type.value = job_type
        dut.sched_req_log2n.value = log2n
        dut.sched_req_k.value = k
        dut.sched_req_e.value = e

    def _check_quiet_in_reset(self):
        dut = self.dut
        for name in ("job_ready", "pay_rd_req_valid", "out_wr_req_valid", "out_wr_dat_valid",
                     "res_valid"):
            assert int(getattr(dut, name).value) == 0, (
                f"cycle {self.cycle}: {name} high in reset")

    def _sample(self):
        dut = self.dut
        if int(dut.busy.value):
            self.busy_seen += 1
        if int(dut.wdog_pulse.value):
            self.wdog_pulses.append(self.cycle)
        if self.decode_request is not None and int(dut.sched_req_ready.value):
            self.decode_request = None
            self.decode_grants += 1

        # Job stream
        if self.current is not None and int(dut.job_valid.value) and int(dut.job_ready.value):
            self.current.accepted = self.cycle
            if self.current.abort_after is not None:
                self.abort_at = self.cycle + self.current.abort_after
            self.active.append(self.current)
            self.current = None

        # Request offers, and the cycles each one has waited so far
        read_valid = int(dut.pay_rd_req_valid.value)
        read_ready = int(dut.pay_rd_req_ready.value)
        write_valid = int(dut.out_wr_req_valid.value)
        write_ready = int(dut.out_wr_req_ready.value)
        if read_valid and not self.read_age:
            self.read_offers.append(self.cycle)
        if write_valid and not self.write_age:
            self.write_offers.append(self.cycle)
        self.read_age = self.read_age + 1 if read_valid and not read_ready else 0
        self.write_age = self.write_age + 1 if write_valid and not write_ready else 0

        # Payload reads
        if read_valid and read_ready:
            self._accept_read(int(dut.pay_rd_req_addr.value), int(dut.pay_rd_req_bytes.value))
        if int(dut.pay_rd_rsp_valid.value) and int(dut.pay_rd_rsp_ready.value):
            if self.beats.popleft()[2]:
                self.read_ends.append(self.cycle)

        # Output writes
        if write_valid and write_ready:
            addr = int(dut.out_wr_req_addr.value)
            beats = int(dut.out_wr_req_beats.value)
            assert addr % BEAT_BYTES == 0, f"cycle {self.cycle}: write at {addr:#x} not aligned"
            assert 1 <= beats <= 1023, f"cycle {self.cycle}: write of {beats} beats"
            request = WriteRequest(addr, beats, self.cycle)
            request.err = self._write_error(addr, beats)
            self.writes.append(request)
        if int(dut.out_wr_dat_valid.value) and int(dut.out_wr_dat_ready.value):
            self._accept_beat(int(dut.out_wr_dat_data.value), int(dut.out_wr_dat_strb.value),
                              int(dut.out_wr_dat_last.value))

        # Results
        if int(dut.res_valid.value) and self.active and self.active[0].offered < 0:
            self.active[0].offered = self.cycle
        if int(dut.res_valid.value) and int(dut.res_ready.value):
            self._accept_result(unpack_result(int(dut.res_data.value)))

    def _accept_read(self, addr, length):
        self.read_requests.append((addr, length, self.cycle))
        job = self._job_reading(addr)
        assert job is not None, f"cycle {self.cycle}: read at {addr:#x} for no active job"
        assert length == job.plan.in_bytes, (
            f"{job}: read of {length} bytes, payload is {job.plan.in_bytes}")
        count = -(-length // BEAT_BYTES)
        first = max(self.cycle, self.beats[-1][0] if self.beats else 0)
        first += self.rng.randint(*self.read_latency)
        for index in range(count):
            chunk = job.payload[BEAT_BYTES * index:BEAT_BYTES * (index + 1)]
            data = int.from_bytes(chunk.ljust(BEAT_BYTES, b"\0"), "little")
            last = int(index == count - 1)
            # rsp_err is defined only with rsp_last, so other beats carry noise
            err = job.read_err if last else self.rng.getrandbits(2)
            self.beats.append((first + index, data, last, err))

    def _job_reading(self, addr):
        for job in self.active:
            if job.in_addr == addr:
                return job
        return None

    def _write_error(self, addr, beats):
        """The job's write error, on every burst or on burst error_burst alone."""
        for job in self.active:
            start = job.out_addr
            stop = start + job.plan.out_beats * BEAT_BYTES
            if start <= addr < stop:
                assert addr + beats * BEAT_BYTES <= stop, (
                    f"{job}: write of {beats} beats at {addr:#x} passes the buffer end {stop:#x}")
                if job.error_burst >= 0 and len(self.writes_of(job)) != job.error_burst:
                    return RESP_OKAY
                return job.write_err
        raise AssertionError(f"cycle {self.cycle}: write at {addr:#x} outside every output buffer")

    def _accept_beat(self, data, strobes, last):
        if self.open_write is None:
            pending = [w for w in self.writes if len(w.data) < w.beats and not w.abandoned]
            assert pending, f"cycle {self.cycle}: write data before its request"
            self.open_write = pending[0]
        request = self.open_write
        request.data.append((data, strobes))
        expected_last = len(request.data) == request.beats
        assert bool(last) == expected_last, (
            f"cycle {self.cycle}: last {last} on beat {len(request.data)} of {request.beats}")
        address = request.addr + BEAT_BYTES * (len(request.data) - 1)
        for byte in range(BEAT_BYTES):
            if (strobes >> byte) & 1:
                self.memory[address + byte] = (data >> (8 * byte)) & 0xFF
        if expected_last:
            request.end_cycle = self.cycle
            self.open_write = None
            delay = self.rng.randint(*self.write_latency)
            start = max(self.cycle, self.responses[-1][0] if self.responses else 0)
            self.responses.append((start + delay, request))

    def _accept_result(self, result):
        assert self.active, f"cycle {self.cycle}: result with no active job"
        job = self.active.pop(0)
        job.result = result
        job.result_cycle = self.cycle
        self.finished.append(job)

    # -----------------------------------------------------------------------
    # Jobs and checks
    # -----------------------------------------------------------------------
    def submit(self, job):
        for address in range(job.out_addr, job.out_addr + job.plan.out_beats * BEAT_BYTES):
            self.memory.pop(address, None)
        self.jobs.append(job)

    def idle(self):
        return (not self.jobs and self.current is None and not self.active and not self.beats
                and not self.responses and self.open_write is None)

    def progress(self):
        return (len(self.jobs), id(self.current), len(self.active), len(self.beats),
                len(self.responses))

    async def run_until_idle(self, limit=20_000):
        """Runs until every job is done; fails after `limit` cycles in which
        nothing moved (the largest job takes under 1,000 cycles)."""
        start = self.cycle
        seen = self.progress()
        while not self.idle():
            await RisingEdge(self.dut.clk)
            now = self.progress()
            if now != seen:
                seen, start = now, self.cycle
            assert self.cycle - start <= limit, (
                f"no progress in {limit} cycles: {len(self.active)} active, {len(self.jobs)} "
                f"queued, {len(self.beats)} read beats, {len(self.responses)} responses")
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        assert not int(self.dut.busy.value), "busy with no job"

    def writes_of(self, job):
        stop = job.out_addr + job.plan.out_beats * BEAT_BYTES
        return [w for w in self.writes
                if job.out_addr <= w.addr < stop and w.cycle >= job.accepted and not w.abandoned]

    def check(self, job, statuses=None):
        """Result, response order and output image of one finished job."""
        assert job.result is not None, f"{job}: no result"
        result = job.result
        assert result["ring"] == D.RING_NP and result["rob"] == job.rob, (
            f"{job}: result ring {result['ring']} entry {result['rob']}")
        assert result["rest"] == 0, f"{job}: result fields past the status are {result['rest']:#x}"
        status = result["status"]
        if statuses is None:
            statuses = [self.expected_status(job)]
        assert status in statuses, f"{job}: status {status:#04x}, expected {statuses}"

        writes = self.writes_of(job)
        offered = job.offered if job.offered >= 0 else job.result_cycle
        for request in writes:
            assert len(request.data) == request.beats, f"{job}: write burst left unfinished"
            assert 0 <= request.response_cycle < offered, (
                f"{job}: result offered at cycle {offered}, write response at "
                f"{request.response_cycle}")
        if status != D.ST_OK:
            return status

        expected = job.expected()
        image = expected.image
        missing = [offset for offset in range(len(image)) if job.out_addr + offset not in self.memory]
        assert not missing, f"{job}: output bytes {missing[:8]} never written"
        for offset, value in enumerate(image):
            got = self.memory[job.out_addr + offset]
            if got != value:
                bit = next(b for b in range(8) if ((got ^ value) >> b) & 1)
                raise AssertionError(f"{job}: output byte {offset} is {got:02x}, model "
                                     f"{value:02x} (first wrong coded bit {8 * offset + bit})")
        end = job.out_addr + len(image)
        for request in writes:
            for index, (_, strobes) in enumerate(request.data):
                for byte in range(BEAT_BYTES):
                    address = request.addr + BEAT_BYTES * index + byte
                    if address >= end:
                        assert not (strobes >> byte) & 1, (
                            f"{job}: strobe high at {address:#x}, past the output")
        return status

    def expected_status(self, job):
        if job.read_err != RESP_OKAY:
            return READ_STATUS[job.read_err]
        if job.write_err != RESP_OKAY:
            return WRITE_STATUS[job.write_err]
        return D.ST_OK
