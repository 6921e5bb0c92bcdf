# ---------------------------------------------------------------------------
# codecon_env.py : driver, monitor and references for code construction
# ---------------------------------------------------------------------------

import functools
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode

from tmg_model import codecon as model
from tmg_model import uci as uci_model

CLOCK_NS = 2
JOB_DCI = 1
JOB_PBCH = 2
TBL_FROZEN = 0
TBL_INFO = 1
TBL_CONST = 2
TBL_PC = 3
CC_TARGET_SCL0 = 0
CC_TARGET_BP = 1
CC_TARGET_UCI = 2
CC_TARGET_SCL1 = 3
DECODE_TARGETS = (CC_TARGET_SCL0, CC_TARGET_BP, CC_TARGET_SCL1)
PC_VALID_BIT = 32
PARITY_BITS = 24
BUILD_LIMIT = 240
TBL_LANES = 4
TBL_ENTRY_W = 33
ROW_BITS = 16


@dataclass
class Request:
    job_type: int
    log2n: int
    k: int
    e: int
    target: int = 0

    @property
    def n(self):
        return 1 << self.log2n

    def __str__(self):
        kind = {JOB_DCI: "DCI", JOB_PBCH: "PBCH"}.get(self.job_type, str(self.job_type))
        return f"{kind} N={self.n} K={self.k} E={self.e} target={self.target}"


@dataclass
class UciRequest:
    """A UCI encoder request: K_r + n_PC, E_r and n_PC of one job's code blocks."""

    job: object

    @property
    def log2n(self):
        return self.job.log2n

    @property
    def n(self):
        return self.job.N

    @property
    def k(self):
        return self.job.K_r + self.job.n_pc

    @property
    def e(self):
        return self.job.E_r

    @property
    def npc(self):
        return self.job.n_pc

    @property
    def target(self):
        return CC_TARGET_UCI

    def __str__(self):
        job = self.job
        return (f"UCI A={job.A} E={job.E} N={job.N} K_r={job.K_r} E_r={job.E_r} "
                f"n_PC={job.n_pc} wm={job.n_pc_wm} {job.mode}")


def uci_request(A, E, log2n):
    return UciRequest(uci_model.plan(A, E, log2n))


@dataclass
class Build:
    request: object
    accepted: int
    done: int = -1
    frozen: dict = field(default_factory=dict)
    info: dict = field(default_factory=dict)
    constant: list = field(default_factory=list)
    pc: list = field(default_factory=list)
    grant: int = 0

    @property
    def is_uci(self):
        return isinstance(self.request, UciRequest)

    @property
    def cycles(self):
        return self.done - self.accepted


# ---------------------------------------------------------------------------
# Clock, reset and watchdog
# ---------------------------------------------------------------------------
class Bench:
    """Drives requests and records every table write, one cycle at a time.

    Inputs change only at falling edges and outputs are read in the
    read-only phase after them, so a handshake seen here happens at the next
    rising edge.
    """

    def __init__(self, dut, watchdog_cycles, scheduler=False):
        self.dut = dut
        self.scheduler = scheduler
        self.engine_queues = {target: [] for target in DECODE_TARGETS}
        self.engine_waiting = {target: None for target in DECODE_TARGETS}
        self.uci_since = None
        self.uci_bp_builds = 0
        self.uci_scl_builds = 0
        self.uci_waits = []
        self.uci_passed = []
        self.uci_over_scl = 0
        self.cycle = 0
        self.watchdog_cycles = watchdog_cycles
        self.queue = []
        self.current = None
        self.uci_queue = []
        self.uci_current = None
        self.grants = []
        self.builds = []
        self.decode_waits = []
        self.decode_since = None
        self.open_build = None
        self.reset_cycles = 0
        self.cycles_in_reset = 0

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.idle_inputs()
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        self.idle_uci()
        self.dut.cc_req_valid.value = 0
        self.dut.cc_req_target.value = 0
        self.dut.cc_req_type.value = 0
        self.dut.cc_req_log2n.value = 0
        self.dut.cc_req_k.value = 0
        self.dut.cc_req_e.value = 0

    def idle_uci(self):
        self.dut.uci_cc_req_valid.value = 0
        self.dut.uci_cc_req_log2n.value = 0
        self.dut.uci_cc_req_k.value = 0
        self.dut.uci_cc_req_e.value = 0
        self.dut.uci_cc_req_npc.value = 0

    def drive_uci(self, request):
        self.dut.uci_cc_req_valid.value = 1
        self.dut.uci_cc_req_log2n.value = request.log2n
        self.dut.uci_cc_req_k.value = request.k
        self.dut.uci_cc_req_e.value = request.e
        self.dut.uci_cc_req_npc.value = request.npc

    def drive(self, request):
        self.dut.cc_req_valid.value = 1
        self.dut.cc_req_target.value = request.target
        self.dut.cc_req_type.value = request.job_type
        self.dut.cc_req_log2n.value = request.log2n
        self.dut.cc_req_k.value = request.k
        self.dut.cc_req_e.value = request.e

    async def step(self):
        """One cycle: drive at the falling edge, then sample."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle <= self.watchdog_cycles, f"cycle watchdog at {self.cycle} cycles"
        if self.reset_cycles:
            self.reset_cycles -= 1
            self.dut.rst_n.value = 0 if self.reset_cycles else 1
        if self.scheduler:
            self.offer_best()
        elif self.current is None and self.queue and self.queue[0][0] <= self.cycle:
            self.current = self.queue.pop(0)[1]
            self.decode_since = self.cycle
        if self.current is not None:
            self.drive(self.current)
        else:
            self.dut.cc_req_valid.value = 0
        if self.uci_current is None and self.uci_queue and self.uci_queue[0][0] <= self.cycle:
            self.uci_current = self.uci_queue.pop(0)[1]
            self.uci_since = self.cycle
            self.uci_bp_builds = 0
            self.uci_scl_builds = 0
        if self.uci_current is not None:
            self.drive_uci(self.uci_current)
        else:
            self.idle_uci()
        await ReadOnly()
        self.sample()

    def sample(self):
        dut = self.dut
        if int(dut.rst_n.value) == 0:
            # outputs are registers, so they clear from the second reset cycle
            assert int(dut.cc_req_ready.value) == 0, "request accepted while in reset"
            assert int(dut.uci_cc_req_ready.value) == 0, "UCI request accepted while in reset"
            if self.cycles_in_reset:
                assert int(dut.tbl_valid.value) == 0, "table write while in reset"
                assert int(dut.cc_done_pulse.value) == 0, "done while in reset"
                assert int(dut.uci_cc_done_pulse.value) == 0, "UCI done while in reset"
            self.cycles_in_reset += 1
            return
        self.cycles_in_reset = 0
        if int(dut.tbl_valid.value):
            assert self.open_build is not None, "table write outside a build"
            select = int(dut.tbl_sel.value)
            address = int(dut.tbl_addr.value)
            data = int(dut.tbl_data.value)
            assert int(dut.tbl_target.value) == self.open_build.request.target
            request = self.open_build.request
            if select == TBL_FROZEN:
                for lane, word in enumerate(lanes(data)):
                    row = TBL_LANES * address + lane
                    if row >= request.n // ROW_BITS:
                        continue
                    assert row not in self.open_build.frozen, f"frozen row {row} written twice"
                    assert word >> ROW_BITS == 0, f"frozen row {row} has high bits {word:09x}"
                    self.open_build.frozen[row] = word
            elif select == TBL_INFO:
                for lane, word in enumerate(lanes(data)):
                    entry = TBL_LANES * address + lane
                    if entry >= request.k:
                        continue
                    assert entry not in self.open_build.info, f"info entry {entry} written twice"
                    self.open_build.info[entry] = word
            elif select == TBL_CONST:
                assert address == 0
                self.open_build.constant.append(data)
            elif select == TBL_PC:
                assert self.open_build.is_uci, "PC word in a decode build"
                assert address == 0, f"PC word at group {address}"
                self.open_build.pc.append(data)
            else:
                raise AssertionError(f"table select {select}")
        done = int(dut.cc_done_pulse.value)
        uci_done = int(dut.uci_cc_done_pulse.value)
        assert not (done and uci_done), "both done pulses in one cycle"
        if done or uci_done:
            assert self.open_build is not None, "done without a build"
            assert bool(uci_done) == self.open_build.is_uci, (
                f"{'UCI' if uci_done else 'scheduler'} done ends {self.open_build.request}")
            self.open_build.done = self.cycle
            self.builds.append(self.open_build)
            self.open_build = None
        sched_taken = self.current is not None and int(dut.cc_req_ready.value)
        uci_taken = self.uci_current is not None and int(dut.uci_cc_req_ready.value)
        assert not (sched_taken and uci_taken), "both requesters granted in one cycle"
        # A free unit takes a waiting request at once
        if self.open_build is None and (self.current is not None or self.uci_current is not None):
            assert sched_taken or uci_taken, "a request waits while the unit is free"
        if sched_taken or uci_taken:
            assert self.open_build is None, "request accepted during a build"
            both_waiting = self.current is not None and self.uci_current is not None
            # A UCI request goes after the offered build until it has waited
            # through four SCL builds (SCL offered) or two BP builds (BP offered)
            if uci_taken and self.current is not None:
                if self.current.target == CC_TARGET_BP:
                    assert self.uci_bp_builds >= 2, (
                        f"UCI build {self.uci_current} granted after {self.uci_bp_builds} BP "
                        f"builds while {self.current} waited")
                else:
                    assert self.uci_scl_builds >= 4, (
                        f"UCI build {self.uci_current} granted after {self.uci_scl_builds} SCL "
                        f"builds while {self.current} waited")
                    self.uci_over_scl += 1
            if sched_taken and self.uci_current is not None:
                if self.current.target == CC_TARGET_BP:
                    assert self.uci_bp_builds < 2, (
                        f"BP build {self.current} granted while a UCI request aged by two BP "
                        f"builds waited")
                    self.uci_bp_builds += 1
                else:
                    assert self.uci_scl_builds < 4, (
                        f"SCL build {self.current} granted while a UCI request aged by four SCL "
                        f"builds waited")
                    self.uci_scl_builds += 1
            if uci_taken:
                self.uci_passed.append((self.uci_bp_builds, self.uci_scl_builds))
            if sched_taken:
                self.decode_waits.append(self.cycle - self.decode_since)
            else:
                self.uci_waits.append(self.cycle - self.uci_since)
            request = self.current if sched_taken else self.uci_current
            self.open_build = Build(request, self.cycle)
            self.grants.append(("uci" if uci_taken else "sched", both_waiting))
            if sched_taken:
                if self.scheduler:
                    self.engine_waiting[self.current.target] = None
                self.current = None
            else:
                self.uci_current = None

    def offer_best(self):
        """The scheduler's offer: of the engines whose request has arrived,
        the SCL engine that has waited longer (SCL0 on a tie), else BP. A BP
        offer not yet taken gives way to an SCL request."""
        for target, queue in self.engine_queues.items():
            if self.engine_waiting[target] is None and queue and queue[0][0] <= self.cycle:
                self.engine_waiting[target] = (self.cycle, queue.pop(0)[1])
        scl = [(since, target == CC_TARGET_SCL1, target)
               for target, waiting in self.engine_waiting.items()
               if waiting is not None and target != CC_TARGET_BP
               for since in (waiting[0],)]
        if scl:
            target = min(scl)[2]
        elif self.engine_waiting[CC_TARGET_BP] is not None:
            target = CC_TARGET_BP
        else:
            self.current = None
            return
        self.decode_since, self.current = self.engine_waiting[target]

    def request(self, request, at_cycle=0):
        if isinstance(request, UciRequest):
            self.uci_queue.append((at_cycle, request))
        elif self.scheduler:
            self.engine_queues[request.target].append((at_cycle, request))
        else:
            self.queue.append((at_cycle, request))

    def busy(self):
        return bool(self.queue or self.current is not None or self.uci_queue
                    or self.uci_current is not None or self.open_build is not None
                    or any(self.engine_queues.values())
                    or any(waiting is not None for waiting in self.engine_waiting.values()))

    async def run_until_idle(self):
        while self.busy():
            await self.step()
        await self.step()

    def assert_reset(self, cycles):
        """Holds rst_n low for the given number of cycles from the next one."""
        self.reset_cycles = cycles + 1
        self.open_build = None


def lanes(data):
    """The four 33-bit lanes of one table write, lane 0 first."""
    mask = (1 << TBL_ENTRY_W) - 1
    return [(data >> (TBL_ENTRY_W * lane)) & mask for lane in range(TBL_LANES)]


# ---------------------------------------------------------------------------
# References
# ---------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def py3gpp_columns(payload_bits):
    """CRC24C parity of each payload bit alone, bit t = p_t."""
    columns = []
    for bit in range(payload_bits):
        unit = np.zeros(payload_bits, dtype=np.int64)
        unit[bit] = 1
        parity = np.asarray(nrCRCEncode(unit, "24C")).ravel()[payload_bits:]
        columns.append(sum(int(value) << t for t, value in enumerate(parity)))
    return columns


@functools.lru_cache(maxsize=None)
def py3gpp_leading_ones(payload_bits):
    block = np.concatenate([np.ones(PARITY_BITS, dtype=np.int64),
                            np.zeros(payload_bits, dtype=np.int64)])
    parity = np.asarray(nrCRCEncode(block, "24C")).ravel()[block.size:]
    return sum(int(value) << t for t, value in enumerate(parity))


def rate_matching_mode(request):
    if request.e >= request.n:
        return "repetition"
    if 16 * request.k <= 7 * request.e:
        return "puncturing"
    return "shortening"


def check_build(build):
    """Compares one build with the model and, where it has the step, py3gpp."""
    if build.is_uci:
        check_uci_build(build)
        return
    assert not build.pc, f"{build.request}: PC word in a decode build"
    request = build.request
    label = str(request)
    tables = model.build_tables(request.job_type, request.log2n, request.k, request.e)

    # Model
    expected_rows = tables.frozen_rows()
    assert sorted(build.frozen) == list(range(len(expected_rows))), f"{label}: frozen rows"
    for row, value in enumerate(expected_rows):
        assert build.frozen[row] == value, (
            f"{label}: frozen row {row} is {build.frozen[row]:04x}, model {value:04x}")
    expected_info = tables.info_words()
    assert sorted(build.info) == list(range(request.k)), f"{label}: info addresses"
    for index, value in enumerate(expected_info):
        assert build.info[index] == value, (
            f"{label}: info entry {index} is {build.info[index]:09x}, model {value:09x}")
    assert build.constant == [tables.constant], f"{label}: constant {build.constant}"

    # py3gpp: interleaver, CRC columns, leading ones and, without rate-matching
    # freezing, the information set
    payload_bits = request.k - PARITY_BITS
    pattern = polar_precode_interleave(request.k)
    columns = py3gpp_columns(payload_bits)
    for index in range(request.k):
        word = build.info[index]
        is_crc = (word >> 32) & 1
        bit = (word >> 24) & 0xFF
        column = word & 0xFFFFFF
        source = payload_bits + bit if is_crc else bit
        assert source == pattern[index], f"{label}: entry {index} carries c_{source}"
        assert column == (0 if is_crc else columns[bit]), f"{label}: column of entry {index}"
    leading = py3gpp_leading_ones(payload_bits) if request.job_type == JOB_DCI else 0
    assert build.constant[0] == leading, f"{label}: constant against py3gpp"
    info_positions = [16 * row + b for row in sorted(build.frozen) for b in range(16)
                      if not (build.frozen[row] >> b) & 1]
    assert len(info_positions) == request.k, f"{label}: {len(info_positions)} info positions"
    if rate_matching_mode(request) == "repetition":
        _, reference = generate_5g_ranking(request.k, request.n)
        assert info_positions == sorted(int(v) for v in reference), f"{label}: info set"


def check_uci_build(build):
    """UCI frozen rows and PC word against the UCI model and, without rate-matching
    freezing or PC bits, the py3gpp ranking."""
    request = build.request
    label = str(request)
    tables = uci_model.tables(request.job)
    expected_rows = tables.frozen_rows()
    assert sorted(build.frozen) == list(range(len(expected_rows))), (
        f"{label}: frozen rows {sorted(build.frozen)}")
    for row, value in enumerate(expected_rows):
        assert build.frozen[row] == value, (
            f"{label}: frozen row {row} is {build.frozen[row]:04x}, model {value:04x}")
    assert not build.info, f"{label}: info entries in a UCI build"
    assert not build.constant, f"{label}: constant in a UCI build"

    assert len(build.pc) == 1, f"{label}: {len(build.pc)} PC words"
    words = lanes(build.pc[0])
    expected = [(1 << PC_VALID_BIT) | position for position in tables.pc_positions]
    expected += [0] * (TBL_LANES - len(expected))
    for lane, (seen, wanted) in enumerate(zip(words, expected)):
        assert seen == wanted, f"{label}: PC lane {lane} is {seen:09x}, model {wanted:09x}"

    info_positions = [16 * row + b for row in sorted(build.frozen) for b in range(16)
                      if not (build.frozen[row] >> b) & 1]
    assert len(info_positions) == request.k, f"{label}: {len(info_positions)} unfrozen"
    if request.job.mode == uci_model.REPETITION:
        _, reference = generate_5g_ranking(request.k, request.n)
        assert info_positions == sorted(int(v) for v in reference), f"{label}: info set"
