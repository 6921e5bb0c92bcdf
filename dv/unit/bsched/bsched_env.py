# ---------------------------------------------------------------------------
# bsched_env.py : models around the scheduler and the expected results
# ---------------------------------------------------------------------------
"""Cycle-stepped models of the command processor, rate recovery, code
construction, the BP engine and the two SCL engines around tmg_bsched.

Every input changes at a falling edge and every output is read in the
read-only phase after it, so a handshake seen in cycle c happens at the
rising edge that ends cycle c. The expected result of each job follows the
scheduler's rules as the specification states them, from the outcomes the
models chose, and never from the scheduler's own state. The internal
signals read are the commit strobes with the slot that they commit (the BP
one, and the SCL one with its engine and kind), which give the cycle, job and
target of a decision, so the models can tell which jobs were waiting then and
which engines could take the job, and check the decision against the rules.
"""

import random
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CLOCK_NS = 2
RING_HP = 0
RING_NP = 1
ROB_DEPTH = {RING_HP: 16, RING_NP: 4}
JOB_DCI = 1
JOB_PBCH = 2
ST_OK = 0x00
ST_NOT_FOUND = 0x01
ST_ERR_RD_SLVERR = 0x22
ST_ERR_RD_DECERR = 0x23
ST_ERR_ECC = 0x30
ST_ERR_WATCHDOG = 0x31
ST_ABORTED = 0x40
ENG_NONE = 0
ENG_BP = 1
ENG_SCL = 2
ENG_SCL1 = 3
BPC_NOT_RUN = 0
BPC_RESOLVED = 1
BPC_CONVERGED = 2
BPC_OSCILLATION = 3
BPC_UNCONVERGED = 4
BPC_WATCHDOG = 5
CC_TARGET = {"scl0": 0, "bp": 1, "scl1": 3}
ENGINE_CODE = {"scl0": ENG_SCL, "scl1": ENG_SCL1, "bp": ENG_BP}
SCL_CODES = (ENG_SCL, ENG_SCL1)
SCL_ENGINES = ("scl0", "scl1")
# Kinds of an SCL commit (scl_commit_kind)
KIND_ONLY = 0
KIND_IDLE = 1
KIND_EARLIER = 2
KIND_TIE = 3
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
PASS_LIMIT = 8
COMMIT_SLACK = 3
NEVER = 1 << 40
WDOG_SATURATED = (1 << 20) - 1
Q_SHIFT_MIN = -2
Q_SHIFT_MAX = 4

# Job bus fields (tmg_defs.vh J_*)
J_FIELDS = {
    "ring": (0, 1), "rob": (1, 4), "type": (5, 4), "log2n": (9, 4), "k": (13, 11),
    "e": (24, 14), "list": (38, 2), "bp_en": (40, 1), "bp_iter": (41, 6), "bp_scale": (47, 5),
    "term": (52, 2), "rnti_cnt": (54, 3), "rnti": (57, 64), "occ_start": (121, 1),
    "occ_cnt": (122, 6), "link": (128, 1), "cce": (129, 8), "agg": (137, 5),
    "in_addr": (142, 40), "link_addr": (182, 40), "out_addr": (222, 40), "index": (262, 10),
    "bp_list": (272, 2), "quant": (274, 1),
}

# Result bus fields (tmg_defs.vh Q_*)
Q_FIELDS = {
    "ring": (0, 1), "rob": (1, 4), "status": (5, 8), "found": (13, 1), "follower": (14, 1),
    "rnti_idx": (15, 2), "rnti": (17, 16), "engine": (33, 2), "bp_iters": (35, 6),
    "bp_class": (41, 3), "retried": (44, 1), "metric": (45, 10), "leader": (55, 10),
    "payload": (65, 144), "bp_extra": (209, 2), "q_shift": (211, 4),
}


def pack(fields, layout):
    word = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word |= value << lsb
    return word


def unpack(word, layout):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------
@dataclass
class Pass:
    """What the models do with one trip of a job through rate recovery."""

    rr: str = "ok"            # ok, slverr, decerr, zero
    bp: str = "miss"          # found, miss, ecc (jobs with BP_EN only)
    scl: str = "ok"           # ok, notfound, ecc, hang
    rr_cycles: int = 20
    bp_cycles: int = 30
    scl_cycles: int = 40
    bp_iters: int = 0
    bp_class: int = BPC_UNCONVERGED
    bp_extra: int = 0         # extra attempts run, or the attempt of a store error
    rnti_idx: int = 0
    metric: int = 0
    payload: int = 0

    def q_shift(self, shift):
        """Shift that rate recovery reports with the done: 0 after a read error."""
        return 0 if self.rr in ("slverr", "decerr") else shift


@dataclass
class Job:
    number: int
    ring: int
    job_type: int
    log2n: int
    k: int
    e: int
    list_log2: int
    rntis: list
    link: int
    passes: list
    bp_en: int = 0
    bp_list: int = 0
    term: int = 0
    iter_cap: int = 1
    scale: int = 1
    quant: int = 0
    shift: int = 0
    rob: int = -1
    accepted: int = -1
    slot: int = -1
    dispatches: list = field(default_factory=list)
    stage: str = "scl"
    in_queue: bool = False
    queued_since: int = -1
    committed: bool = False
    engine_final: int = ENG_NONE
    runs: list = field(default_factory=list)
    bp_iters: int = 0
    bp_class: int = BPC_NOT_RUN
    bp_extra: int = 0
    bp_resume: int = 0
    bp_starts: int = 0
    scl_starts: int = 0
    natural: dict = None
    natural_cycle: int = -1
    abort_cycle: int = -1
    result: dict = None
    result_cycle: int = -1
    pass_index: int = 0
    rr_done_cycle: int = -1
    passes_sure: int = 0
    passes_maybe: int = 0
    commit_cycle: int = -1
    cc_cycle: int = -1
    scl_full_at_dispatch: bool = False
    q_shift: int = 0

    def __post_init__(self):
        self.stage = "bp" if self.bp_en else "scl"

    @property
    def in_addr(self):
        return 0x10_0000_0000 + self.number * 0x1000

    @property
    def link_addr(self):
        return 0x20_0000_0000 + self.number * 0x1000 if self.link else 0

    @property
    def current(self):
        return self.passes[min(self.pass_index, len(self.passes) - 1)]

    def word(self):
        rnti = 0
        for index, value in enumerate(self.rntis):
            rnti |= value << (16 * index)
        return pack({
            "ring": self.ring, "rob": self.rob, "type": self.job_type, "log2n": self.log2n,
            "k": self.k, "e": self.e, "list": self.list_log2, "bp_en": self.bp_en,
            "bp_iter": self.iter_cap, "bp_scale": self.scale, "term": self.term,
            "rnti_cnt": len(self.rntis), "rnti": rnti, "link": self.link,
            "in_addr": self.in_addr, "link_addr": self.link_addr, "index": self.number % 1024,
            "bp_list": self.bp_list, "quant": self.quant,
        }, J_FIELDS)

    def enter_queue(self, cycle):
        self.in_queue = True
        self.queued_since = cycle
        self.committed = False
        self.passes_sure = 0
        self.passes_maybe = 0

    def ended_naturally(self, outcome, cycle):
        if self.natural is None:
            self.natural = outcome
            self.natural_cycle = cycle

    def plain(self, status, engine=ENG_NONE):
        """A result without a decode; the BP fields name a finished BP pass,
        and an aborted record has no extra attempts."""
        return {"status": status, "found": 0, "rnti_idx": 0, "rnti": 0, "engine": engine,
                "metric": 0, "payload": 0, "bp_iters": self.bp_iters, "bp_class": self.bp_class,
                "bp_extra": 0 if status == ST_ABORTED else self.bp_extra}

    def expected(self):
        aborted = self.abort_cycle >= 0 and (self.natural is None or self.natural_cycle > self.abort_cycle)
        outcome = dict(self.plain(ST_ABORTED, self.engine_final) if aborted else self.natural)
        outcome["retried"] = 1 if self.pass_index > 0 else 0
        # The shift of the last done, in OK and NOT_FOUND records only
        reported = outcome["status"] in (ST_OK, ST_NOT_FOUND)
        outcome["q_shift"] = (self.q_shift & 0xF) if reported else 0
        return outcome


def random_pass(rng, job_type, rnti_count, weights=None, bp_weights=None):
    weights = weights or {"ok": 60, "notfound": 15, "ecc": 8, "slverr": 5, "decerr": 4, "zero": 8}
    kind = rng.choices(list(weights), list(weights.values()))[0]
    step = Pass(rr_cycles=rng.choice([3, 10, 40, 120, 260]), scl_cycles=rng.choice([2, 15, 60, 300]))
    if kind in ("slverr", "decerr", "zero"):
        step.rr = kind
    else:
        step.scl = kind
    step.rnti_idx = rng.randrange(rnti_count) if job_type == JOB_DCI else 0
    step.metric = rng.randrange(1024)
    step.payload = rng.getrandbits(144)
    bp_weights = bp_weights or {"found": 45, "miss": 45, "ecc": 10}
    step.bp = rng.choices(list(bp_weights), list(bp_weights.values()))[0]
    step.bp_cycles = rng.choice([1, 8, 50, 200])
    if step.bp == "found":
        step.bp_iters = rng.randint(1, 63)
        step.bp_class = BPC_RESOLVED
    else:
        step.bp_class = rng.choice([BPC_NOT_RUN, BPC_CONVERGED, BPC_OSCILLATION, BPC_UNCONVERGED,
                                    BPC_WATCHDOG])
        step.bp_iters = 0 if step.bp_class == BPC_NOT_RUN else rng.randint(1, 63)
    return step


def make_job(rng, number, ring, weights=None, bp_share=0.0, bp_weights=None):
    job_type = JOB_DCI if ring == RING_HP else JOB_PBCH
    log2n = rng.randint(6, 9)
    k = 56 if job_type == JOB_PBCH else rng.randint(36, min(164, 1 << log2n))
    rntis = [rng.getrandbits(16) for _ in range(rng.randint(1, 4))]
    passes = [random_pass(rng, job_type, len(rntis), weights, bp_weights),
              random_pass(rng, job_type, len(rntis), weights, bp_weights)]
    # BP_LIST is carried for every job and used only with BP_EN. Its values
    # come from a generator of their own, so the other draws stay as they were.
    list_rng = random.Random(0x5EED0000 + number)
    bp_list = list_rng.randint(0, 3)
    for step in passes:
        step.bp_extra = 0 if step.bp_class == BPC_NOT_RUN else list_rng.randint(0, bp_list)
    # QUANT and the shift likewise. A retry reads the same bytes with the same
    # M, so both passes report the same shift.
    quant_rng = random.Random(0x0A0A0000 + number)
    quant = quant_rng.randint(0, 1)
    shift = quant_rng.randint(Q_SHIFT_MIN, Q_SHIFT_MAX) if quant else 0
    return Job(number=number, ring=ring, job_type=job_type, log2n=log2n, k=k,
               e=1 + number % 8000, list_log2=rng.randint(0, 3), rntis=rntis,
               link=rng.randint(0, 1) if ring == RING_HP else 0, passes=passes,
               bp_en=int(rng.random() < bp_share), bp_list=bp_list, term=rng.randint(0, 2),
               iter_cap=rng.randint(1, 63), scale=rng.randint(1, 16), quant=quant, shift=shift)


# ---------------------------------------------------------------------------
# Engines
# ---------------------------------------------------------------------------
class Engine:
    """Next table set, job and result of one engine."""

    def __init__(self, name):
        self.name = name
        self.kind = "bp" if name == "bp" else "scl"
        self.lane = SCL_ENGINES.index(name) if self.kind == "scl" else None
        self.target = CC_TARGET[name]
        self.code = ENGINE_CODE[name]
        self.reset()

    def reset(self):
        self.tables_for = None
        self.next_written = False
        self.next_free_low = 0
        self.free_driven = 0
        self.job = None
        self.result = None
        self.result_at = -1
        self.aborted = False
        self.expired = False
        self.accepted_at = -1
        self.committed_job = None
        self.commit_cycle = -1
        self.requested = False
        self.guard_cycle = -10

    @property
    def idle(self):
        return self.job is None

    @property
    def committed(self):
        return self.committed_job is not None


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed, watchdog_cycles, res_ready_rate=0.8, job_rate=0.7,
                 rr_ready_rate=0.7, cc_ready_rate=0.6, next_free_rate=0.9, rr_depth=1,
                 cc_latencies=(2, 8, 30, 120, 200), wdog_scl=5000, scl_enable=3,
                 job_ready_rate=0.5, start_together=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.shift_rng = random.Random(seed + 0x5A17)
        self.cycle = 0
        self.watchdog_cycles = watchdog_cycles
        self.res_ready_rate = res_ready_rate
        self.job_rate = job_rate
        self.rr_ready_rate = rr_ready_rate
        self.cc_ready_rate = cc_ready_rate
        self.next_free_rate = next_free_rate
        self.rr_depth = rr_depth
        self.cc_latencies = cc_latencies
        self.wdog_scl = wdog_scl
        self.wdog_driven = wdog_scl
        self.wdog_before = wdog_scl
        self.scl_enable = scl_enable
        self.job_ready_rate = job_ready_rate
        self.start_together = start_together
        self.pending = {RING_HP: [], RING_NP: []}
        self.offered_job = None
        self.scl0 = Engine("scl0")
        self.scl1 = Engine("scl1")
        self.bp = Engine("bp")
        self.engines = {"scl0": self.scl0, "scl1": self.scl1, "bp": self.bp}
        self.scl_engines = [self.scl0, self.scl1]
        self.reset_state()
        self.abort_start = {RING_HP: -1, RING_NP: -1}
        self.completed = []
        self.slot_uses = [0] * 8
        self.dispatch_order = {RING_HP: [], RING_NP: []}
        self.commits = []
        self.retries = 0
        self.abort_pulses = {"scl0": 0, "scl1": 0, "bp": 0}
        self.discards = {"scl0": 0, "scl1": 0, "bp": 0}
        self.expiries = 0
        self.engine_expiries = {"scl0": 0, "scl1": 0}
        self.expiry_log = []
        self.most_passes = {"scl": 0, "bp": 0}
        self.both_busy = 0
        self.both_scl_busy = 0
        self.kinds = {}
        self.scl_commits = {"scl0": 0, "scl1": 0}
        self.cc_waits = 0
        self.cc_fires = []
        self.cc_hold_until = -1
        self.misses = 0
        self.reset_job = None
        self.reset_job_delay = -1
        self.reset_end = -1
        self.in_reset = False
        self.reset_cycles_left = 0
        self.jobs = {}

    def reset_state(self):
        """Model state that a reset clears."""
        self.rob_free = {ring: list(range(depth)) for ring, depth in ROB_DEPTH.items()}
        self.outstanding = {}
        self.slot_job = {}
        self.rr_active = []
        self.rr_done_offer = None
        self.cc_open = None
        self.cc_engine = None
        self.cc_done_at = -1
        self.cc_valid_last = False
        for engine in self.engines.values():
            engine.reset()
        self.abort = {RING_HP: False, RING_NP: False}
        if getattr(self, "offered_job", None) is not None:
            self.rob_free[self.offered_job.ring].remove(self.offered_job.rob)

    # ---------------------------------------------------------------- set-up
    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        dut = self.dut
        dut.rst_n.value = 0
        dut.job_valid.value = 0
        dut.job_data.value = 0
        dut.res_ready.value = 0
        dut.abort_hp.value = 0
        dut.abort_np.value = 0
        dut.rr_start_ready.value = 0
        dut.rr_done_valid.value = 0
        dut.rr_done_slot.value = 0
        dut.rr_done_err.value = 0
        dut.rr_done_all_zero.value = 0
        dut.rr_done_q_shift.value = 0
        dut.cc_req_ready.value = 0
        dut.cc_done_pulse.value = 0
        dut.scl_enable.value = self.scl_enable
        dut.scl_next_free.value = 3
        dut.scl_job_ready.value = 0
        dut.bp_next_free.value = 1
        dut.bp_job_ready.value = 0
        dut.wdog_scl.value = self.wdog_scl
        self.drive_scl_results()
        self.drive_bp_result(None)
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def add(self, job):
        self.pending[job.ring].append(job)
        self.jobs[job.in_addr] = job

    def drive_scl_results(self):
        """Both SCL result lanes, lane e in bits [W*e + W-1 : W*e]."""
        dut = self.dut
        idle = {"status": 0, "found": 0, "rnti_idx": 0, "metric": 0, "payload": 0}
        widths = {"status": 8, "found": 1, "rnti_idx": 2, "metric": 10, "payload": 144}
        words = {name: 0 for name in widths}
        valid = 0
        for engine in getattr(self, "scl_engines", []):
            result = engine.result or idle
            if engine.result:
                valid |= 1 << engine.lane
            for name, width in widths.items():
                words[name] |= result[name] << (width * engine.lane)
        dut.scl_res_valid.value = valid
        for name, word in words.items():
            getattr(dut, f"scl_res_{name}").value = word

    def drive_bp_result(self, result):
        dut = self.dut
        dut.bp_res_valid.value = 1 if result else 0
        result = result or {"status": 0, "found": 0, "rnti_idx": 0, "iters": 0, "class": 0,
                            "payload": 0, "extra": 0}
        dut.bp_res_extra.value = result["extra"]
        dut.bp_res_status.value = result["status"]
        dut.bp_res_found.value = result["found"]
        dut.bp_res_rnti_idx.value = result["rnti_idx"]
        dut.bp_res_iters.value = result["iters"]
        dut.bp_res_class.value = result["class"]
        dut.bp_res_payload.value = result["payload"]

    def set_abort(self, ring, level):
        if level and not self.abort[ring]:
            self.abort_start[ring] = self.cycle + 1
            for job in self.outstanding.values():
                if job.ring == ring and job.abort_cycle < 0:
                    job.abort_cycle = self.cycle + 1
        self.abort[ring] = level

    def reset(self, cycles):
        self.reset_cycles_left = cycles

    @property
    def scl_abort_pulses(self):
        return self.abort_pulses["scl0"] + self.abort_pulses["scl1"]

    # ---------------------------------------------------------------- drive
    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.reset_cycles_left:
            self.reset_cycles_left -= 1
            dut.rst_n.value = 0
            if not self.in_reset:
                self.in_reset = True
                self.reset_state()
                self.cycles_in_reset = 0
        elif self.in_reset:
            dut.rst_n.value = 1
            self.in_reset = False
            self.reset_end = self.cycle
            self.reset_job = self.offered_job

        # Command processor: one job on the bus, held until taken
        if self.offered_job is None:
            rings = [ring for ring in (RING_HP, RING_NP)
                     if self.pending[ring] and self.rob_free[ring]
                     and (not self.abort[ring] or rng.random() < 0.05)]
            if rings and rng.random() < self.job_rate:
                ring = rng.choice(rings)
                job = self.pending[ring].pop(0)
                job.rob = self.rob_free[ring].pop(rng.randrange(len(self.rob_free[ring])))
                self.offered_job = job
        dut.job_valid.value = 1 if self.offered_job else 0
        dut.job_data.value = self.offered_job.word() if self.offered_job else 0
        dut.res_ready.value = 1 if rng.random() < self.res_ready_rate else 0
        dut.abort_hp.value = int(self.abort[RING_HP])
        dut.abort_np.value = int(self.abort[RING_NP])
        dut.wdog_scl.value = self.wdog_scl
        self.wdog_before = self.wdog_driven
        self.wdog_driven = self.wdog_scl
        dut.scl_enable.value = self.scl_enable

        # Rate recovery
        dut.rr_start_ready.value = int(len(self.rr_active) < self.rr_depth
                                       and rng.random() < self.rr_ready_rate)
        if self.rr_done_offer is None and self.rr_active:
            slot, job, due = self.rr_active[0]
            if self.cycle >= due:
                self.rr_done_offer = self.rr_active.pop(0)
        if self.rr_done_offer:
            slot, job, _ = self.rr_done_offer
            kind = job.current.rr
            dut.rr_done_valid.value = 1
            dut.rr_done_slot.value = slot
            dut.rr_done_err.value = {"slverr": RESP_SLVERR, "decerr": RESP_DECERR}.get(kind, RESP_OKAY)
            dut.rr_done_all_zero.value = int(kind == "zero")
            dut.rr_done_q_shift.value = job.current.q_shift(job.shift) & 0xF
        else:
            dut.rr_done_valid.value = 0
            # Any value while no done is offered
            dut.rr_done_q_shift.value = self.shift_rng.getrandbits(4)

        # Code construction
        # cc_hold_until stands for a UCI build that holds the unit
        dut.cc_req_ready.value = int(self.cc_open is None and self.cycle >= self.cc_hold_until
                                     and rng.random() < self.cc_ready_rate)
        pulse = self.cc_open is not None and self.cycle == self.cc_done_at
        dut.cc_done_pulse.value = int(pulse)

        # Engines: the next set stays full from the table writes until a job
        # takes it or the scheduler discards it. With start_together, the idle
        # SCL engines share one ready coin, so two offers can start at once.
        coin = rng.random() < self.job_ready_rate
        scl_free = 0
        scl_ready = 0
        for engine in self.engines.values():
            if engine.next_free_low:
                engine.next_free_low -= 1
            elif rng.random() > self.next_free_rate:
                engine.next_free_low = rng.randint(1, 12)
            shared = self.start_together and engine.kind == "scl"
            ready = int(engine.idle and (coin if shared else rng.random() < self.job_ready_rate))
            free = int(engine.next_free_low == 0 and not engine.next_written)
            engine.free_driven = free
            if engine.kind == "scl":
                scl_free |= free << engine.lane
                scl_ready |= ready << engine.lane
            else:
                dut.bp_next_free.value = free
                dut.bp_job_ready.value = ready
            if engine.job is not None and engine.result is None and self.cycle >= engine.result_at:
                engine.result = self.engine_outcome(engine)
        dut.scl_next_free.value = scl_free
        dut.scl_job_ready.value = scl_ready
        self.drive_scl_results()
        self.drive_bp_result(self.bp.result)

    def engine_outcome(self, engine):
        job = engine.job
        step = job.current
        rng = self.rng
        if engine.kind == "bp":
            junk = {"iters": rng.randint(0, 63), "class": rng.randint(0, 5),
                    "extra": rng.randint(0, 3)}
            if engine.aborted:
                return {"status": ST_ABORTED, "found": 0, "rnti_idx": 0, "payload": 0, **junk}
            if step.bp == "found":
                return {"status": ST_OK, "found": 1, "rnti_idx": step.rnti_idx,
                        "iters": step.bp_iters, "class": BPC_RESOLVED, "payload": step.payload,
                        "extra": step.bp_extra}
            if step.bp == "ecc":
                # the attempt whose reload was uncorrectable
                return {"status": ST_ERR_ECC, "found": 0, "rnti_idx": 0, "payload": 0,
                        **junk, "extra": step.bp_extra}
            return {"status": ST_NOT_FOUND, "found": 0, "rnti_idx": 0, "iters": step.bp_iters,
                    "class": step.bp_class, "payload": 0, "extra": step.bp_extra}
        if engine.aborted:
            return {"status": ST_ABORTED, "found": 0, "rnti_idx": 0, "metric": 0, "payload": 0}
        if step.scl == "ok":
            return {"status": ST_OK, "found": 1, "rnti_idx": step.rnti_idx,
                    "metric": step.metric, "payload": step.payload}
        if step.scl == "ecc":
            return {"status": ST_ERR_ECC, "found": 0, "rnti_idx": 0, "metric": 0, "payload": 0}
        return {"status": ST_NOT_FOUND, "found": 0, "rnti_idx": 0, "metric": step.metric,
                "payload": 0}

    # ---------------------------------------------------------------- sample
    def sample(self):
        dut = self.dut
        value = lambda name: int(getattr(dut, name).value)
        if value("rst_n") == 0:
            for ready in ("job_ready", "rr_done_ready", "scl_res_ready", "bp_res_ready"):
                assert value(ready) == 0, f"{ready} high in reset"
            if self.cycles_in_reset:
                for valid in ("res_valid", "rr_start_valid", "cc_req_valid", "scl_job_valid",
                              "scl_abort_pulse", "scl_wdog_pulse", "bp_job_valid",
                              "bp_abort_pulse"):
                    assert value(valid) == 0, f"{valid} high in reset"
            self.cycles_in_reset += 1
            return
        cycle = self.cycle

        # Commits: the engine choice, and queue order and priority among the
        # jobs waiting when the engine committed
        pulse = value("scl_commit_pulse")
        self.check_scl_commit(pulse, value("scl_commit_kind"), cycle)
        strobes = [(engine, (pulse >> engine.lane) & 1, "commit_choice")
                   for engine in self.scl_engines]
        strobes.append((self.bp, value("bp_commit_fire"), "bp_commit_choice"))
        for engine, strobe, choice in strobes:
            if strobe:
                assert not engine.committed, f"second {engine.name} commit before the first started"
                one_hot = value(choice)
                assert one_hot and one_hot & (one_hot - 1) == 0, f"{choice} {one_hot:#x}"
                job = self.slot_job[one_hot.bit_length() - 1]
                waiting = [other for other in self.outstanding.values()
                           if other.in_queue and other.stage == engine.kind
                           and other.natural is None and other.abort_cycle < 0]
                self.commit(job, cycle, engine, waiting)
                engine.committed_job = job
                engine.commit_cycle = cycle
                engine.requested = False

        # Job intake
        if self.offered_job and value("job_ready"):
            job = self.offered_job
            job.accepted = cycle
            if job is self.reset_job:
                self.reset_job_delay = cycle - self.reset_end
            if self.abort[job.ring]:
                job.abort_cycle = cycle
            key = (job.ring, job.rob)
            assert key not in self.outstanding
            self.outstanding[key] = job
            self.offered_job = None

        # Rate recovery start
        if value("rr_start_valid") and value("rr_start_ready"):
            slot = value("rr_start_slot")
            job = self.job_by_addr(value("rr_start_in_addr"))
            assert slot not in [entry[0] for entry in self.rr_active], f"slot {slot} fetched twice"
            assert job.result is None, f"job {job.number} sent to rate recovery after its result"
            assert value("rr_start_e") == job.e and value("rr_start_k") == job.k
            assert value("rr_start_log2n") == job.log2n
            assert value("rr_start_link") == job.link
            assert value("rr_start_quant") == job.quant, (
                f"job {job.number} started with QUANT {value('rr_start_quant')}, expected {job.quant}")
            if job.link:
                assert value("rr_start_link_addr") == job.link_addr
            if job.dispatches:
                assert job.slot == slot, "a retry moved to another slot"
                assert job.pass_index == 1 and len(job.dispatches) == 1, (
                    f"job {job.number} read from memory a third time")
            else:
                self.dispatch_order[job.ring].append(job.number)
                self.slot_uses[slot] += 1
            job.slot = slot
            job.dispatches.append(cycle)
            job.scl_full_at_dispatch = all(engine.committed for engine in self.scl_engines)
            job.enter_queue(cycle)
            self.slot_job[slot] = job
            self.rr_active.append((slot, job, cycle + job.current.rr_cycles))

        # Rate recovery done
        if self.rr_done_offer and value("rr_done_ready"):
            slot, job, _ = self.rr_done_offer
            kind = job.current.rr
            job.rr_done_cycle = cycle
            job.q_shift = job.current.q_shift(job.shift)
            if kind in ("slverr", "decerr"):
                status = ST_ERR_RD_SLVERR if kind == "slverr" else ST_ERR_RD_DECERR
                job.ended_naturally(job.plain(status), cycle)
            elif kind == "zero":
                job.ended_naturally(job.plain(ST_NOT_FOUND), cycle)
            self.rr_done_offer = None

        # Code construction
        cc_valid = bool(value("cc_req_valid"))
        if cc_valid and value("cc_req_ready"):
            target = value("cc_req_target")
            self.check_cc_order(target, cycle)
            names = [name for name, engine in self.engines.items() if engine.target == target]
            assert names, f"tables requested for target {target}"
            engine = self.engines[names[0]]
            job = self.job_by_e(value("cc_req_e"))
            assert value("cc_req_type") == job.job_type
            assert value("cc_req_log2n") == job.log2n and value("cc_req_k") == job.k
            assert not engine.next_written, f"{engine.name} tables requested into a full next set"
            assert self.cc_open is None, "second table request while a build is open"
            assert engine.committed_job is job, (
                f"{engine.name} tables requested for job {job.number}, which is not committed to it")
            job.cc_cycle = cycle
            self.cc_open = job
            self.cc_engine = engine
            self.cc_done_at = cycle + self.rng.choice(self.cc_latencies)
            engine.tables_for = None
        if value("cc_done_pulse"):
            self.cc_engine.tables_for = self.cc_open
            self.cc_engine.next_written = True
            self.cc_open = None
            self.cc_engine = None

        # Discard of a cancelled job's tables
        discards = [(engine, (value("scl_next_discard_pulse") >> engine.lane) & 1)
                    for engine in self.scl_engines]
        discards.append((self.bp, value("bp_next_discard_pulse")))
        for engine, discard in discards:
            if discard:
                assert engine.next_written, f"discard of an empty {engine.name} next set"
                assert engine.tables_for is not None, "discard without tables"
                job = engine.tables_for
                assert job.natural is not None or job.abort_cycle >= 0, (
                    f"{engine.name} discarded the tables of job {job.number}, which had not ended")
                engine.tables_for = None
                engine.next_written = False
                engine.committed_job = None
                engine.guard_cycle = cycle
                self.discards[engine.name] += 1

        # Engine starts
        for engine in self.scl_engines:
            lane = engine.lane
            if (value("scl_job_valid") >> lane) & 1 and (value("scl_job_ready") >> lane) & 1:
                self.start_job(engine, self.lane_reader(value, lane), cycle)
        if value("bp_job_valid") and value("bp_job_ready"):
            self.start_job(self.bp, lambda name, width: value(f"bp_{name}"), cycle)

        # Abort and watchdog pulses
        for engine in self.scl_engines:
            self.check_watchdog(engine, (value("scl_wdog_pulse") >> engine.lane) & 1, cycle)
        aborts = [(engine, (value("scl_abort_pulse") >> engine.lane) & 1) for engine in self.scl_engines]
        aborts.append((self.bp, value("bp_abort_pulse")))
        for engine, abort in aborts:
            if abort:
                self.abort_pulses[engine.name] += 1
                job = engine.job
                assert job is not None, f"{engine.name} abort pulse with the engine idle"
                expiry = engine.kind == "scl" and (value("scl_wdog_pulse") >> engine.lane) & 1
                assert self.abort[job.ring] or expiry, f"{engine.name} abort pulse without a cause"
                assert not engine.aborted, f"second {engine.name} abort pulse for one job"
                if engine.result is None:
                    engine.aborted = True
                    engine.result_at = min(engine.result_at, cycle + self.rng.randint(1, 4))

        # Engine results
        for engine in self.scl_engines:
            if engine.result is not None and (value("scl_res_ready") >> engine.lane) & 1:
                self.take_scl(engine, cycle)
        if self.bp.result is not None and value("bp_res_ready"):
            self.take_bp(cycle)
        busy = [engine.job for engine in self.engines.values() if engine.job is not None]
        assert len(busy) == len(set(id(job) for job in busy)), "one job in two engines"
        if self.bp.job is not None and any(engine.job is not None for engine in self.scl_engines):
            self.both_busy += 1
        if all(engine.job is not None for engine in self.scl_engines):
            self.both_scl_busy += 1

        # Results
        if value("res_valid") and value("res_ready"):
            offered = self.job_by_addr(value("rr_start_in_addr")) if value("rr_start_valid") else None
            self.take_result(unpack(value("res_data"), Q_FIELDS), cycle, offered)

    def lane_reader(self, value, lane):
        """Reads one lane of an SCL bus of width bits a lane. The other lane
        may hold unknown bits while its valid is low, so only this lane's bits
        are converted."""
        def read(name, width):
            bits = str(getattr(self.dut, f"scl_{name}").value)
            end = len(bits) - width * lane
            return int(bits[end - width:end], 2)
        return read

    def scl_able(self, cycle):
        """SCL engines that may take a commit in this cycle: enabled (SCL0
        alone for an enable of 0), next set free, nothing committed, and no
        start or discard in the cycle before."""
        enable = self.scl_enable or 1
        return [engine for engine in self.scl_engines
                if (enable >> engine.lane) & 1 and engine.free_driven and not engine.committed
                and engine.guard_cycle != cycle - 1]

    def check_scl_commit(self, pulse, kind, cycle):
        """The engine and kind of an SCL commit follow the choice rule, and a
        job that has waited in the SCL queues is committed when an engine can
        take it."""
        able = self.scl_able(cycle)
        if pulse == 0:
            waiting = [job for job in self.outstanding.values()
                       if job.in_queue and job.stage == "scl" and job.natural is None
                       and job.abort_cycle < 0 and job.queued_since <= cycle - COMMIT_SLACK]
            assert not (able and waiting), (
                f"cycle {cycle}: job {waiting[0].number if waiting else -1} waits while "
                f"{[engine.name for engine in able]} could take it")
            return
        assert pulse in (1, 2), f"SCL commit to engines {pulse:#b} at once"
        if len(able) == 1:
            expected, expected_kind = able[0], KIND_ONLY
        elif not able:
            raise AssertionError(f"cycle {cycle}: SCL commit with no engine able to take it")
        else:
            idle = [engine for engine in able if engine.job is None]
            if len(idle) == 1:
                expected, expected_kind = idle[0], KIND_IDLE
            elif len(idle) == 2 or self.scl0.accepted_at == self.scl1.accepted_at:
                expected, expected_kind = self.scl0, KIND_TIE
            else:
                expected = min(able, key=lambda engine: engine.accepted_at)
                expected_kind = KIND_EARLIER
        taken = self.scl_engines[pulse.bit_length() - 1]
        assert taken is expected and kind == expected_kind, (
            f"cycle {cycle}: commit to {taken.name} kind {kind}, expected {expected.name} "
            f"kind {expected_kind} (able {[engine.name for engine in able]})")
        both_busy = expected_kind == KIND_TIE and all(engine.job for engine in able)
        label = "tie_busy" if both_busy else expected_kind
        self.kinds[label] = self.kinds.get(label, 0) + 1
        self.scl_commits[taken.name] += 1

    def check_cc_order(self, target, cycle):
        """Build order at each taken request: SCL engines before BP, and of two
        SCL engines the one committed earlier, the older job on a tie. The
        request register reads the commits of two cycles before."""
        owner = [engine for engine in self.engines.values() if engine.target == target]
        assert owner, f"tables requested for target {target}"
        owner = owner[0]
        assert owner.committed and not owner.requested, f"{owner.name} tables requested twice"
        owner.requested = True
        # An SCL request waits for the build in progress and at most the other
        # engine's SCL build. It is offered two cycles after its commit.
        if owner.kind == "scl":
            passing = [name for at, name in self.cc_fires if at >= owner.commit_cycle + 2]
            assert len(passing) <= 1 and all(name != "bp" for name in passing), (
                f"{owner.name} tables of job {owner.committed_job.number} waited for {passing}")
        self.cc_fires.append((cycle, owner.name))
        for engine in self.engines.values():
            if (engine is owner or not engine.committed or engine.requested
                    or engine.commit_cycle > cycle - 2):
                continue
            self.cc_waits += 1
            if engine.kind == "scl" and owner.kind == "bp":
                raise AssertionError(f"BP tables of job {owner.committed_job.number} went ahead "
                                     f"of {engine.name} job {engine.committed_job.number}")
            if engine.kind == "scl" and owner.kind == "scl":
                earlier = engine.commit_cycle < owner.commit_cycle or (
                    engine.commit_cycle == owner.commit_cycle
                    and engine.committed_job.accepted < owner.committed_job.accepted)
                assert not earlier, (
                    f"{owner.name} tables of job {owner.committed_job.number} went ahead of "
                    f"{engine.name} job {engine.committed_job.number}, which waited longer")

    def start_job(self, engine, field_of, cycle):
        name = engine.name
        slot = field_of("job_slot", 3)
        job = self.slot_job[slot]
        assert engine.tables_for is job, f"job {job.number} started on tables of another job"
        assert job.natural is None, f"job {job.number} started after it ended"
        assert job.rr_done_cycle >= job.dispatches[-1], "started before its slot was full"
        assert job.stage == engine.kind, f"job {job.number} of stage {job.stage} started in {name}"
        assert field_of("job_k", 11) == job.k and field_of("job_log2n", 4) == job.log2n
        assert field_of("job_type", 4) == job.job_type
        assert field_of("job_rnti_cnt", 3) == len(job.rntis)
        rnti = field_of("job_rnti", 64)
        for index, expected in enumerate(job.rntis):
            assert (rnti >> (16 * index)) & 0xFFFF == expected
        if engine.kind == "scl":
            assert field_of("job_list_log2", 2) == job.list_log2
            job.scl_starts += 1
        else:
            assert field_of("job_term", 2) == job.term
            assert field_of("job_iter_cap", 6) == job.iter_cap
            assert field_of("job_scale", 5) == job.scale
            assert field_of("job_e", 14) == job.e
            assert field_of("job_list", 2) == job.bp_list
            assert field_of("job_attempt", 2) == job.bp_resume, (
                f"job {job.number} BP dispatch at attempt {field_of('job_attempt', 2)}, "
                f"expected {job.bp_resume}")
            job.bp_starts += 1
        assert engine.committed_job is job, f"{name} started job {job.number}, committed elsewhere"
        job.runs.append(name)
        engine.tables_for = None
        engine.next_written = False
        engine.committed_job = None
        engine.guard_cycle = cycle
        engine.job = job
        engine.aborted = False
        engine.expired = False
        engine.result = None
        engine.accepted_at = cycle
        step = job.current
        if engine.kind == "bp":
            engine.result_at = cycle + step.bp_cycles
        else:
            engine.result_at = NEVER if step.scl == "hang" else cycle + step.scl_cycles
        engine.next_free_low = self.rng.randint(0, 3)

    def check_watchdog(self, engine, pulse, cycle):
        """An SCL watchdog counts the cycles of its engine's job from the
        cycle after the start, and expires in the first cycle in which that
        count of a job without a result and without an abort has reached
        WDOG_SCL as driven in the same cycle. The pulse follows one cycle
        later. The count saturates at the largest limit."""
        due = False
        if engine.job is not None and not engine.expired and not engine.aborted:
            check = cycle - 1
            count = min(check - engine.accepted_at - 1, WDOG_SATURATED)
            job = engine.job
            abort_seen = job.abort_cycle >= 0 and job.abort_cycle <= check
            due = count >= self.wdog_before and engine.result_at > check and not abort_seen
        assert pulse == int(due), (
            f"{engine.name} watchdog pulse {pulse}, expected {int(due)} at cycle {cycle}")
        if pulse:
            assert (int(self.dut.scl_abort_pulse.value) >> engine.lane) & 1, (
                "watchdog expiry without the abort pulse")
            engine.expired = True
            self.expiries += 1
            self.expiry_log.append((cycle, engine.name, engine.job))
            self.engine_expiries[engine.name] += 1

    def take_scl(self, engine, cycle):
        job = engine.job
        result = engine.result
        abort_seen = self.abort[job.ring] or job.abort_cycle >= 0
        first = (result["status"] == ST_ERR_ECC or engine.expired) and job.pass_index == 0
        if first and not abort_seen:
            job.pass_index = 1
            self.retries += 1
        elif first:
            job.engine_final = engine.code
            job.ended_naturally(job.plain(ST_ABORTED, engine.code), cycle)
        else:
            job.engine_final = engine.code
            status = ST_ERR_WATCHDOG if engine.expired else result["status"]
            found = status == ST_OK
            dci = found and job.job_type == JOB_DCI
            outcome = job.plain(status, engine.code)
            outcome.update({
                "found": int(found), "rnti_idx": result["rnti_idx"] if dci else 0,
                "rnti": job.rntis[result["rnti_idx"]] if dci else 0,
                "metric": result["metric"] if found else 0,
                "payload": result["payload"] if found else 0})
            job.ended_naturally(outcome, cycle)
        engine.job = None
        engine.result = None

    def take_bp(self, cycle):
        engine = self.bp
        job = engine.job
        result = engine.result
        status = result["status"]
        abort_seen = self.abort[job.ring] or job.abort_cycle >= 0
        first = status == ST_ERR_ECC and job.pass_index == 0
        if first and not abort_seen:
            job.pass_index = 1
            job.bp_resume = result["extra"]
            self.retries += 1
        elif status == ST_NOT_FOUND and not abort_seen:
            job.bp_iters = result["iters"]
            job.bp_class = result["class"]
            job.bp_extra = result["extra"]
            job.stage = "scl"
            job.enter_queue(cycle)
            self.misses += 1
        elif first or status == ST_NOT_FOUND:
            job.engine_final = ENG_BP
            job.ended_naturally(job.plain(ST_ABORTED, ENG_BP), cycle)
        else:
            job.engine_final = ENG_BP
            found = status == ST_OK
            dci = found and job.job_type == JOB_DCI
            outcome = job.plain(status, ENG_BP)
            if found:
                outcome.update({
                    "found": 1, "rnti_idx": result["rnti_idx"] if dci else 0,
                    "rnti": job.rntis[result["rnti_idx"]] if dci else 0,
                    "payload": result["payload"], "bp_iters": result["iters"],
                    "bp_class": BPC_RESOLVED, "bp_extra": result["extra"]})
            job.ended_naturally(outcome, cycle)
        engine.job = None
        engine.result = None

    def job_by_addr(self, address):
        assert address in self.jobs, f"rate recovery started for unknown buffer {address:#x}"
        return self.jobs[address]

    def job_by_e(self, e):
        for job in self.outstanding.values():
            if job.e == e:
                return job
        raise AssertionError(f"tables requested for unknown job (E = {e})")

    # ---------------------------------------------------------------- checks
    def commit(self, job, decided, engine, candidates):
        """Queue order and priority at commit, per queue pair (BP, or SCL
        for both SCL engines together).

        The candidates are the jobs that waited in the engine's queue when it
        committed. A job that entered its queue within COMMIT_SLACK cycles of the decision
        may or may not have been seen by it, so each normal job keeps two pass
        counts since it entered its queue: the high-priority commits that
        surely passed it at the head, which must never exceed 8, and those that
        may have, below 8 of which it must not jump a waiting high-priority job.
        """
        assert job.stage == engine.kind, (
            f"job {job.number} of stage {job.stage} committed to {engine.name}")
        assert job.in_queue and not job.committed, f"job {job.number} committed twice in one pass"
        job.committed = True
        job.in_queue = False
        job.commit_cycle = decided
        self.commits.append((job.ring, job.number, decided, engine.name))

        def waiting(ring, slack):
            return sorted((other for other in candidates
                           if other.ring == ring and other is not job
                           and other.queued_since <= decided - slack),
                          key=lambda other: other.accepted)

        normal_sure, normal_maybe = waiting(RING_NP, COMMIT_SLACK), waiting(RING_NP, 0)
        high_sure = waiting(RING_HP, COMMIT_SLACK)
        same_ring = normal_sure if job.ring == RING_NP else high_sure
        older = [other for other in same_ring if other.accepted < job.accepted]
        assert not older, f"job {job.number} committed before the older job {older[0].number}"

        if job.ring == RING_HP:
            oldest_sure = normal_sure[0].accepted if normal_sure else None
            for other in normal_maybe:
                if oldest_sure is None or other.accepted <= oldest_sure:
                    other.passes_maybe += 1
            if normal_sure and normal_maybe[0] is normal_sure[0]:
                head = normal_sure[0]
                head.passes_sure += 1
                self.most_passes[engine.kind] = max(self.most_passes[engine.kind], head.passes_sure)
                assert head.passes_sure <= PASS_LIMIT, (
                    f"normal job {head.number} passed by {head.passes_sure} high-priority "
                    f"{engine.kind} commits")
        elif high_sure and job.passes_maybe < PASS_LIMIT:
            raise AssertionError(f"normal job {job.number} committed to {engine.name} ahead of "
                                 f"high-priority job {high_sure[0].number} after "
                                 f"{job.passes_maybe} passes")

    def take_result(self, result, cycle, offered=None):
        key = (result["ring"], result["rob"])
        assert key in self.outstanding, f"result for {key} without a job"
        job = self.outstanding.pop(key)
        # LLR reads of a job in rate recovery, or offered to it, would outlive the record
        in_rate_recovery = [entry for entry in self.rr_active + [self.rr_done_offer]
                            if entry is not None and entry[1] is job]
        assert not in_rate_recovery, f"job {job.number} reported while in rate recovery"
        assert offered is not job, f"job {job.number} reported while offered to rate recovery"
        assert all(job is not engine.job for engine in self.engines.values()), (
            f"job {job.number} reported while in an engine")
        expected = job.expected()
        assert job.natural is not None or job.abort_cycle >= 0, f"job {job.number} result out of nothing"
        for name, value in expected.items():
            assert result[name] == value, (
                f"job {job.number} ring {job.ring}: {name} is {result[name]:#x}, expected {value:#x} "
                f"(result {result}, natural {job.natural} at {job.natural_cycle}, abort {job.abort_cycle})")
        for name in ("follower", "leader"):
            assert result[name] == 0, f"{name} is {result[name]}"
        job.result = result
        job.result_cycle = cycle
        self.rob_free[job.ring].append(job.rob)
        self.completed.append(job)

    def check_dispatch_order(self):
        for ring, numbers in self.dispatch_order.items():
            accepted = sorted(numbers, key=lambda number: number)
            assert numbers == accepted, f"ring {ring} dispatched out of order: {numbers[:20]}"

    # ---------------------------------------------------------------- run
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > self.watchdog_cycles:
            for job in self.outstanding.values():
                self.dut._log.error("waiting: job %d ring %d stage %s queued %s committed %s "
                                    "slot %d dispatches %s natural %s abort %d", job.number,
                                    job.ring, job.stage, job.in_queue, job.committed, job.slot,
                                    job.dispatches, job.natural, job.abort_cycle)
            raise AssertionError(f"cycle watchdog at {self.cycle} cycles")
        self.drive()
        await ReadOnly()
        self.sample()

    def busy(self):
        return (any(self.pending.values()) or self.offered_job is not None
                or bool(self.outstanding) or self.reset_cycles_left > 0)

    async def run(self, hook=None):
        while self.busy():
            if hook:
                hook(self)
            await self.step()
        for _ in range(20):
            await self.step()
        assert not self.outstanding


# ---------------------------------------------------------------------------
# Job sets
# ---------------------------------------------------------------------------
def add_jobs(bench, rng, count, hp_share=0.6, weights=None, first=0, bp_share=0.0, bp_weights=None):
    jobs = []
    for number in range(first, first + count):
        ring = RING_HP if rng.random() < hp_share else RING_NP
        job = make_job(rng, number, ring, weights, bp_share, bp_weights)
        bench.add(job)
        jobs.append(job)
    return jobs


def statuses(jobs):
    counts = {}
    for job in jobs:
        counts[job.result["status"]] = counts.get(job.result["status"], 0) + 1
    return counts
