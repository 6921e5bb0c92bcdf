# ---------------------------------------------------------------------------
# front_env.py : clock, APB and client models for front tests
# ---------------------------------------------------------------------------

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer

from front_spec import bus_fields

ROOT = Path(__file__).resolve().parents[3]
FIELDS = bus_fields(ROOT / "rtl" / "include" / "tmg_defs.vh")
CLOCK_PS = 2034
AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3


def widths(prefix, total):
    """Field widths of a bus from consecutive LSB positions."""
    names = sorted((value, name) for name, value in FIELDS.items() if name.startswith(prefix))
    result = {}
    for index, (lsb, name) in enumerate(names):
        end = names[index + 1][0] if index + 1 < len(names) else total
        result[name[len(prefix):-len("_LSB")]] = (lsb, end - lsb)
    return result


JOB_FIELDS = widths("J_", FIELDS["JOB_W"])
RESULT_FIELDS = widths("Q_", FIELDS["RESULT_W"])


def unpack(value, layout):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


def pack(fields, layout):
    value = 0
    for name, field in fields.items():
        lsb, width = layout[name]
        if field >> width:
            raise ValueError(f"{name} = {field:#x} does not fit {width} bits")
        value |= field << lsb
    return value


def read(signal):
    return int(signal.value)


# ---------------------------------------------------------------------------
# Clock, reset and watchdog
# ---------------------------------------------------------------------------
class Watchdog:
    """Fails the test when it runs past its cycle budget."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.count = 0
        self.expired = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.count < self.cycles:
            await RisingEdge(self.dut.clk)
            self.count += 1
        self.expired = True
        raise AssertionError(f"cycle watchdog expired after {self.cycles} cycles")

    def check(self):
        assert not self.expired, f"cycle watchdog expired after {self.cycles} cycles"


async def start_clock(dut):
    """Starts the clock low, with reset asserted and the APB idle, so the
    first edge already sees driven inputs."""
    dut.rst_n.value = 0
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))


async def reset(dut, cycles=4):
    """Holds rst_n low for a number of rising edges. It changes only at falling
    edges, so no checker samples it in the time step of the edge it acts on."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def after_edge(dut):
    """Returns 1 ps after the next rising edge. Inputs driven from here are
    never taken as values of that edge, whatever the simulator's order."""
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")


async def cycles(dut, count):
    for _ in range(count):
        await after_edge(dut)


# ---------------------------------------------------------------------------
# APB master
# ---------------------------------------------------------------------------
class ApbError(Exception):
    pass


class Apb:
    """Cycle-exact APB4 master. Signals change 1 ps after the rising edge and the
    slave is sampled at the falling edge of the access phase."""

    def __init__(self, dut):
        self.dut = dut
        self.lock = Lock()
        self.log = []
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0
        dut.s_apb_pprot.value = 0

    async def transfer(self, address, write, data=0, strb=0xF, setup_now=False):
        """One transfer; returns (read data, pslverr, wait states)."""
        dut = self.dut
        async with self.lock:
            if not setup_now:
                await after_edge(dut)
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = int(write)
            dut.s_apb_paddr.value = address
            dut.s_apb_pwdata.value = data if write else 0
            dut.s_apb_pstrb.value = strb if write else 0
            await after_edge(dut)
            dut.s_apb_penable.value = 1
            waits = 0
            while True:
                await FallingEdge(dut.clk)
                if read(dut.s_apb_pready):
                    break
                waits += 1
                await after_edge(dut)
            rdata = read(dut.s_apb_prdata)
            error = read(dut.s_apb_pslverr)
            await after_edge(dut)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = 0
            dut.s_apb_pstrb.value = 0
            self.log.append((address, write, data, strb, rdata, error))
            return rdata, error, waits

    async def write(self, address, data, strb=0xF, error=False):
        _, got, _ = await self.transfer(address, True, data, strb)
        if bool(got) != error:
            raise ApbError(f"write {address:#05x}: PSLVERR {got}, expected {int(error)}")

    async def read(self, address, error=False):
        value, got, _ = await self.transfer(address, False)
        if bool(got) != error:
            raise ApbError(f"read {address:#05x}: PSLVERR {got}, expected {int(error)}")
        return value


# ---------------------------------------------------------------------------
# Memory
# ---------------------------------------------------------------------------
class Memory:
    def __init__(self):
        self.data = {}

    def write(self, address, data, strobes=None):
        for offset, byte in enumerate(data):
            if strobes is None or (strobes >> offset) & 1:
                self.data[address + offset] = byte

    def read(self, address, length):
        return bytes(self.data.get(address + offset, 0) for offset in range(length))


# ---------------------------------------------------------------------------
# Descriptor read clients
# ---------------------------------------------------------------------------
class DescReader:
    """Both descriptor read clients of the DMA, with latency, gaps and
    injected errors."""

    def __init__(self, dut, memory, rng, ready_rate=0.7, valid_rate=0.8, latency=(2, 12)):
        self.dut = dut
        self.memory = memory
        self.rng = rng
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.latency = latency
        self.errors = {}
        self.requests = [[], []]
        self.pending = [[], []]
        self.beats = [None, None]
        self.cycle = 0
        self.paused = [False, False]
        self.req_ready = [0, 0]
        self.rsp_valid = [0, 0]
        dut.desc_rd_req_ready.value = 0
        dut.desc_rd_rsp_valid.value = 0
        dut.desc_rd_rsp_data.value = 0
        dut.desc_rd_rsp_last.value = 0
        dut.desc_rd_rsp_err.value = 0
        self.task = cocotb.start_soon(self._run())

    def inject(self, address, code, length=None):
        """Error on reads of the address, or only on reads of that length
        (64 for a fetch, 32 for a scan)."""
        self.errors[(address, length)] = code

    def outstanding(self, client):
        return len(self.pending[client]) + (1 if self.beats[client] else 0)

    def _beats(self, address, length, code):
        beats = []
        count = (length + 15) // 16
        for index in range(count):
            data = int.from_bytes(self.memory.read(address + 16 * index, 16), "little")
            if code:
                data = self.rng.getrandbits(128)
            beats.append((data, index == count - 1, code if index == count - 1 else 0))
        return beats

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            in_reset = not read(dut.rst_n)
            if not in_reset:
                req_valid = read(dut.desc_rd_req_valid)
                rsp_ready = read(dut.desc_rd_rsp_ready)
                taken_req = [bool((req_valid >> c) & 1 and self.req_ready[c]) for c in range(2)]
                taken_rsp = [bool(self.rsp_valid[c] and (rsp_ready >> c) & 1) for c in range(2)]
                requests = {}
                for c in range(2):
                    if taken_req[c]:
                        addresses = dut.desc_rd_req_addr.value
                        lengths = dut.desc_rd_req_bytes.value
                        requests[c] = (int(addresses[40 * c + 39:40 * c]),
                                       int(lengths[14 * c + 13:14 * c]))
            await after_edge(dut)
            self.cycle += 1
            if in_reset:
                # The memory side is reset with the block
                self.pending = [[], []]
                self.beats = [None, None]
                self.req_ready = [0, 0]
                self.rsp_valid = [0, 0]
                dut.desc_rd_req_ready.value = 0
                dut.desc_rd_rsp_valid.value = 0
                continue
            for client in range(2):
                if taken_req[client]:
                    address, length = requests[client]
                    self.requests[client].append((address, length, self.cycle))
                    due = self.cycle + self.rng.randint(*self.latency)
                    code = self.errors.get((address, length), self.errors.get((address, None), 0))
                    self.pending[client].append((due, self._beats(address, length, code)))
                if taken_rsp[client]:
                    self.beats[client].pop(0)
                    if not self.beats[client]:
                        self.beats[client] = None
                if self.beats[client] is None and self.pending[client]:
                    if self.pending[client][0][0] <= self.cycle:
                        self.beats[client] = self.pending[client].pop(0)[1]
            data = last = err = valid = ready = 0
            for client in range(2):
                self.req_ready[client] = int(self.rng.random() < self.ready_rate)
                ready |= self.req_ready[client] << client
                beat_valid = 0
                if self.beats[client]:
                    # A beat once offered stays offered until it is taken
                    start = not self.paused[client] and self.rng.random() < self.valid_rate
                    beat_valid = int(bool(self.rsp_valid[client]) or start)
                self.rsp_valid[client] = beat_valid
                if self.beats[client]:
                    beat_data, beat_last, beat_err = self.beats[client][0]
                    data |= beat_data << (128 * client)
                    last |= int(beat_last) << client
                    err |= beat_err << (2 * client)
                valid |= beat_valid << client
            dut.desc_rd_req_ready.value = ready
            dut.desc_rd_rsp_valid.value = valid
            dut.desc_rd_rsp_data.value = data
            dut.desc_rd_rsp_last.value = last
            dut.desc_rd_rsp_err.value = err


# ---------------------------------------------------------------------------
# Record write client
# ---------------------------------------------------------------------------
class RecordWriter:
    """The DMA's record write client: applies writes to memory and answers
    each request once all its beats are in."""

    def __init__(self, dut, memory, rng, ready_rate=0.7, latency=(1, 10)):
        self.dut = dut
        self.memory = memory
        self.rng = rng
        self.ready_rate = ready_rate
        self.latency = latency
        self.errors = {}
        self.log = []
        self.current = None
        self.responses = []
        self.cycle = 0
        self.count = 0
        self.req_ready = 0
        self.dat_ready = 0
        dut.rec_wr_req_ready.value = 0
        dut.rec_wr_dat_ready.value = 0
        dut.rec_wr_rsp_valid.value = 0
        dut.rec_wr_rsp_err.value = 0
        self.task = cocotb.start_soon(self._run())

    def inject(self, request_number, code):
        """Error response on the request with this number, counted from 0."""
        self.errors[request_number] = code

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            in_reset = not read(dut.rst_n)
            req = dat = False
            if not in_reset:
                req = read(dut.rec_wr_req_valid) and self.req_ready
                dat = read(dut.rec_wr_dat_valid) and self.dat_ready
            if req:
                address = read(dut.rec_wr_req_addr)
                beats = read(dut.rec_wr_req_beats)
            if dat:
                data = read(dut.rec_wr_dat_data)
                strb = read(dut.rec_wr_dat_strb)
                last = read(dut.rec_wr_dat_last)
            await after_edge(dut)
            self.cycle += 1
            if in_reset:
                self.current = None
                self.responses = []
                self.req_ready = self.dat_ready = 0
                dut.rec_wr_req_ready.value = 0
                dut.rec_wr_dat_ready.value = 0
                dut.rec_wr_rsp_valid.value = 0
                continue
            if req:
                assert self.current is None, "record request before the last one's beats"
                self.current = dict(address=address, beats=beats, data=[], number=self.count)
                self.log.append(("req", self.cycle, address, beats))
                self.count += 1
            if dat:
                assert self.current is not None, "record beat without a request"
                beat = len(self.current["data"])
                self.current["data"].append((data, strb))
                self.log.append(("beat", self.cycle, data, strb, last))
                assert bool(last) == (beat + 1 == self.current["beats"]), "WLAST misplaced"
                if beat + 1 == self.current["beats"]:
                    # A write answered with an error leaves memory as it was
                    code = self.errors.get(self.current["number"], AXI_OKAY)
                    if code == AXI_OKAY:
                        for index, (value, strobes) in enumerate(self.current["data"]):
                            self.memory.write(self.current["address"] + 16 * index,
                                              value.to_bytes(16, "little"), strobes)
                    due = self.cycle + self.rng.randint(*self.latency)
                    self.responses.append((due, code, self.current))
                    self.current = None
            valid = err = 0
            if self.responses and self.responses[0][0] <= self.cycle:
                _, code, request = self.responses.pop(0)
                valid, err = 1, code
                self.log.append(("rsp", self.cycle, code, request["address"]))
            self.req_ready = int(self.rng.random() < self.ready_rate)
            self.dat_ready = int(self.rng.random() < self.ready_rate)
            dut.rec_wr_req_ready.value = self.req_ready
            dut.rec_wr_dat_ready.value = self.dat_ready
            dut.rec_wr_rsp_valid.value = valid
            dut.rec_wr_rsp_err.value = err


# ---------------------------------------------------------------------------
# Scheduler
# ---------------------------------------------------------------------------
def job_result(job):
    """The decode outcome that the scheduler model returns for a job. It
    depends only on the job's own fields, so the expected record can be
    formed from the descriptor."""
    rng = random.Random(job["IN_ADDR"] * 7919 + job["CCE"])
    found = rng.random() < 0.5
    rnti_count = max(1, min(job["RNTI_CNT"], 4))
    index = rng.randrange(rnti_count)
    rnti = (job["RNTI"] >> (16 * index)) & 0xFFFF
    return dict(
        STATUS=0x00 if found else 0x01,
        FOUND=int(found),
        FOLLOWER=rng.getrandbits(1),
        RNTI_IDX=index if found else 0,
        RNTI=rnti if found else 0,
        ENGINE=rng.choice((1, 2)),
        BP_ITERS=rng.getrandbits(6),
        BP_CLASS=rng.randrange(6),
        RETRIED=rng.getrandbits(1),
        METRIC=rng.getrandbits(10),
        LEADER=rng.getrandbits(10),
        PAYLOAD=rng.getrandbits(140) if found else 0,
        BP_EXTRA=rng.getrandbits(2),
        Q_SHIFT=(rng.randint(-2, 4) & 0xF) if job.get("QUANT") else 0,
    )


def error_result(status):
    """A job that ended without a decode outcome, such as on an LLR read
    error, outside every engine."""
    result = dict.fromkeys(("FOUND", "FOLLOWER", "RNTI_IDX", "RNTI", "ENGINE", "BP_ITERS",
                            "BP_CLASS", "RETRIED", "METRIC", "LEADER", "PAYLOAD", "BP_EXTRA",
                            "Q_SHIFT"), 0)
    result["STATUS"] = status
    return result


class Scheduler:
    """Takes jobs and returns one result per job, in random order. A job
    whose ring and index are in errors ends with that status."""

    def __init__(self, dut, rng, ready_rate=0.7, delay=(1, 40)):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.delay = delay
        self.jobs = []
        self.pending = []
        self.returned = []
        self.errors = {}
        self.hold = False
        self.released = 0
        self.manual = False
        self.ready_waits_for_valid = False
        self.accepts = None
        self.cycle = 0
        self.job_ready = 0
        self.res_valid = 0
        self.current = None
        dut.job_ready.value = 0
        dut.res_valid.value = 0
        dut.res_data.value = 0
        self.task = cocotb.start_soon(self._run())

    def release(self, count):
        """Lets the oldest held results go."""
        self.released += count

    def outstanding(self, ring=None):
        return [job for _, job in self.pending if ring is None or job["RING"] == ring] + (
            [self.current[1]] if self.current and (ring is None or self.current[1]["RING"] == ring)
            else [])

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            in_reset = not read(dut.rst_n)
            took_job = gave = False
            job_offered = False
            if not in_reset:
                job_offered = read(dut.job_valid)
                took_job = job_offered and self.job_ready
                if took_job:
                    job = unpack(read(dut.job_data), JOB_FIELDS)
                gave = self.res_valid and read(dut.res_ready)
                aborts = (read(dut.abort_hp), read(dut.abort_np))
            await after_edge(dut)
            self.cycle += 1
            if in_reset:
                self.pending = []
                self.current = None
                self.res_valid = self.job_ready = 0
                dut.res_valid.value = 0
                dut.job_ready.value = 0
                continue
            if took_job:
                job["cycle"] = self.cycle
                self.jobs.append(job)
                due = self.cycle + self.rng.randint(*self.delay)
                self.pending.append((due, job))
            if gave:
                self.returned.append((self.cycle, self.current[1], self.current[0]))
                self.current = None
            if self.manual:
                # The test drives the result bus itself
                self.res_valid = self.job_ready = 0
                dut.job_ready.value = 0
                continue
            if self.current is None and self.pending:
                # Jobs of an aborting ring are given up at once
                ready = [item for item in self.pending
                         if aborts[item[1]["RING"]] or (not self.hold and item[0] <= self.cycle)]
                if not ready and self.released:
                    ready = [self.pending[0]]
                    self.released -= 1
                if ready:
                    item = self.rng.choice(ready)
                    self.pending.remove(item)
                    job = item[1]
                    result = job_result(job)
                    if (job["RING"], job["INDEX"]) in self.errors:
                        result = error_result(self.errors[(job["RING"], job["INDEX"])])
                    if aborts[job["RING"]]:
                        result["STATUS"] = 0x40 if self.rng.random() < 0.5 else 0x01
                        if result["STATUS"] == 0x40:
                            result["Q_SHIFT"] = 0
                    result["RING"] = job["RING"]
                    result["ROB"] = job["ROB"]
                    self.current = (result, job)
            self.res_valid = int(self.current is not None)
            dut.res_valid.value = self.res_valid
            dut.res_data.value = pack(self.current[0], RESULT_FIELDS) if self.current else 0
            self.job_ready = int(self.rng.random() < self.ready_rate)
            if self.ready_waits_for_valid:
                # A sink may hold ready low until it sees valid
                self.job_ready = int(self.job_ready and job_offered and not took_job)
            if self.accepts is not None and read(dut.job_valid):
                # Another sink shares the bus and decides for some jobs
                offered = unpack(read(dut.job_data), JOB_FIELDS)
                self.job_ready = int(self.accepts(offered, self.job_ready))
            dut.job_ready.value = self.job_ready
