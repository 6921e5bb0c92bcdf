# ---------------------------------------------------------------------------
# test_cmd_admit.py : high-priority admission queue tests
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from front_env import CLOCK_PS, JOB_FIELDS, Watchdog, after_edge, pack, read, unpack
from front_spec import DCI, HP

SEED = 37
DEPTH = 16
SEND_BUDGET = 40
SCAN_CYCLES = 6
DECIDE = 4

# Scan roles, as the group table reports them
ROLE_CODE = {"N": 0, "L": 1, "F": 2}

# ===========================================================================
# Set-up
# ===========================================================================
IDLE_INPUTS = dict(
    size=DEPTH, aborting=0, cancel=0, start_stale=0, dispatch=0, dispatch_entry=0, dispatch_job=0,
    dispatch_job_data=0, scan_done_pulse=0, scan_busy=0, lookup_role=0, lookup_leader=0,
    lookup_rntis=0, lookup_rnti_count=0, send_ready=0, rob_head_valid=0, rob_head_entry=0,
    rob_head_status=0, rob_head_use_result=0, rob_head_result=0, retire=0, cache_wr_ready=1,
    cache_rd_ready=1, cache_rd_stored=0, cache_rd_done_pulse=0, cache_rd_complete=0,
    cache_rd_found=0, cache_rd_rnti=0, cache_rd_rnti_idx=0, cache_rd_engine=0,
    cache_rd_bp_iters=0, cache_rd_bp_class=0, cache_rd_retried=0, cache_rd_metric=0,
    cache_rd_bp_extra=0, cache_rd_q_shift=0, cache_rd_payload=0,
)


async def start(dut):
    """Clock and idle inputs, then a reset of four edges. Returns at the
    falling edge where rst_n rises, so an input driven next is taken at the
    first edge after reset."""
    dut.rst_n.value = 0
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    await FallingEdge(dut.clk)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def dci_job(rng, entry, index, occ_count=0):
    """A checked high-priority DCI job, outside an occasion or starting one
    of occ_count candidates."""
    fields = dict(
        RING=HP, ROB=entry, TYPE=DCI, LOG2N=rng.randint(6, 9), K=rng.randint(36, 64),
        E=rng.randint(64, 8192), LIST=rng.getrandbits(2), BP_EN=rng.getrandbits(1),
        BP_ITER=rng.randint(1, 63), BP_SCALE=rng.randint(1, 16), TERM=rng.randint(0, 2),
        RNTI_CNT=rng.randint(1, 4), RNTI=rng.getrandbits(64), OCC_START=int(occ_count > 0),
        OCC_CNT=occ_count if occ_count else rng.getrandbits(6), LINK=rng.getrandbits(1), CCE=rng.getrandbits(8),
        AGG=rng.choice((1, 2, 4, 8, 16)), IN_ADDR=rng.getrandbits(40),
        LINK_ADDR=rng.getrandbits(40), OUT_ADDR=rng.getrandbits(40), INDEX=index,
        BP_LIST=rng.getrandbits(2), QUANT=rng.getrandbits(1),
    )
    return pack(fields, JOB_FIELDS)


def expected_send(job, union=None):
    """A high-priority job is sent as dispatched, with J_OUT_ADDR 0. A
    leader carries the union of its group's RNTIs instead of its own."""
    fields = unpack(job, JOB_FIELDS)
    fields["OUT_ADDR"] = 0
    if union is not None:
        fields["RNTI"], fields["RNTI_CNT"] = union
    return pack(fields, JOB_FIELDS)


# ===========================================================================
# Drivers
# ===========================================================================
class Dispatcher:
    """Presents checked jobs in ring order, one a cycle at most. Like the
    checks, it dispatches only while dispatch_ready is high and holds the job
    otherwise. Edges are counted from the first edge after reset."""

    def __init__(self, dut):
        self.dut = dut
        self.pending = []
        self.taken = []
        self.task = cocotb.start_soon(self._run())

    def add(self, job):
        self.pending.append(job)

    async def _run(self):
        dut = self.dut
        edge = 0
        while True:
            present = bool(self.pending) and read(dut.dispatch_ready) == 1
            if present:
                job = self.pending[0]
                dut.dispatch.value = 1
                dut.dispatch_entry.value = unpack(job, JOB_FIELDS)["ROB"]
                dut.dispatch_job.value = 1
                dut.dispatch_job_data.value = job
            else:
                dut.dispatch.value = 0
            await RisingEdge(dut.clk)
            edge += 1
            if present:
                self.taken.append((edge, self.pending.pop(0)))
            await FallingEdge(dut.clk)


class Receiver:
    """Takes every offer of the admission and notes the edge that takes it."""

    def __init__(self, dut):
        self.dut = dut
        self.sent = []
        dut.send_ready.value = 1
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = 0
        while True:
            if read(dut.send_valid) and read(dut.send_ready):
                self.sent.append((edge + 1, read(dut.send_data)))
            await RisingEdge(dut.clk)
            edge += 1
            await FallingEdge(dut.clk)


async def wait_sent(dut, receiver, count, budget):
    for _ in range(budget):
        if len(receiver.sent) >= count:
            return
        await after_edge(dut)


def known(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class Scan:
    """Occasion scan and group table. The scan ends a fixed time after its
    start, and the table gives each position the role of a plan, with the
    leader's position and the group's union."""

    def __init__(self, dut, roles, unions):
        self.dut = dut
        self.roles = roles
        self.unions = unions
        self.starts = 0
        self.task = cocotb.start_soon(self._run())

    def leader_of(self, position):
        leaders = [index for index in range(position + 1) if self.roles[index] == "L"]
        return leaders[-1] if self.roles[position] == "F" else position

    async def _run(self):
        dut = self.dut
        left = 0
        while True:
            # Position and group are not reset, so they read as unknown until
            # the first occasion
            position = known(dut.lookup_position)
            group = known(dut.lookup_group)
            if position is not None and position < len(self.roles):
                dut.lookup_role.value = ROLE_CODE[self.roles[position]]
                dut.lookup_leader.value = self.leader_of(position)
            if group in self.unions:
                dut.lookup_rntis.value, dut.lookup_rnti_count.value = self.unions[group]
            # Busy from the cycle after the start until the done pulse
            dut.scan_busy.value = int(left > 0)
            dut.scan_done_pulse.value = int(left == 1)
            await Timer(1, unit="ps")
            started = read(dut.scan_start_valid)
            await RisingEdge(dut.clk)
            if started:
                self.starts += 1
                left = SCAN_CYCLES
            else:
                left = max(0, left - 1)
            await FallingEdge(dut.clk)


async def decide_cycles(dut, found):
    """Edges that end an admission step, counted like the drivers."""
    edge = 0
    while True:
        decided = read(dut.admit_state_reg) == DECIDE
        await RisingEdge(dut.clk)
        edge += 1
        if decided:
            found.append(edge)
        await FallingEdge(dut.clk)


def check_sent(dispatcher, receiver, unions=None):
    """Every taken job is sent once, in ring order, with its own fields."""
    assert len(receiver.sent) == len(dispatcher.taken), (
        f"{len(dispatcher.taken)} dispatches taken, {len(receiver.sent)} jobs sent"
    )
    for number, ((_, job), (_, data)) in enumerate(zip(dispatcher.taken, receiver.sent)):
        want = expected_send(job, (unions or {}).get(number))
        if data != want:
            got = unpack(data, JOB_FIELDS)
            wrong = {name: (got[name], value)
                     for name, value in unpack(want, JOB_FIELDS).items() if got[name] != value}
            raise AssertionError(f"job {number}: fields (got, expected) {wrong}")


# ===========================================================================
# Tests
# ===========================================================================
@cocotb.test()
async def test_dispatch_after_reset(dut):
    """A job dispatched from the first cycle after reset is sent."""
    rng = random.Random(SEED)
    watchdog = Watchdog(dut, 400)
    await start(dut)
    dispatcher = Dispatcher(dut)
    receiver = Receiver(dut)
    dispatcher.add(dci_job(rng, 0, 100))
    await wait_sent(dut, receiver, 1, SEND_BUDGET)
    assert receiver.sent, (
        f"the job dispatched in the first cycle after reset was not sent within "
        f"{SEND_BUDGET} cycles (level of the admission queue "
        f"{read(dut.u_items.level)}), so its push was lost"
    )

    # A second job must follow in order
    dispatcher.add(dci_job(rng, 1, 101))
    await wait_sent(dut, receiver, 2, SEND_BUDGET)
    check_sent(dispatcher, receiver)
    watchdog.check()


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs dispatched one a cycle from the first cycle after reset are sent
    in order, and the admission rate is reported."""
    rng = random.Random(SEED + 1)
    watchdog = Watchdog(dut, 2000)
    await start(dut)
    dispatcher = Dispatcher(dut)
    receiver = Receiver(dut)
    for entry in range(DEPTH):
        dispatcher.add(dci_job(rng, entry, 200 + entry))
    await wait_sent(dut, receiver, DEPTH, DEPTH * SEND_BUDGET)
    check_sent(dispatcher, receiver)

    first_taken = dispatcher.taken[0][0]
    send_cycles = [cycle for cycle, _ in receiver.sent]
    spacing = (send_cycles[-1] - send_cycles[0]) / (len(send_cycles) - 1)
    dut._log.info(
        "admission: %d jobs, first sent %d cycles after its dispatch, %.2f cycles a job after it",
        len(send_cycles), send_cycles[0] - first_taken, spacing)
    watchdog.check()


@cocotb.test()
async def test_occasion_roles(dut):
    """An occasion dispatched from the first cycle after reset: leaders are
    sent with their group's union, followers are released without a job, and
    the cycles of each admission step are reported."""
    rng = random.Random(SEED + 2)
    watchdog = Watchdog(dut, 2000)
    roles = "LFLFNLFF"
    unions = {position: (rng.getrandbits(64), rng.randint(1, 4))
              for position, role in enumerate(roles) if role == "L"}
    await start(dut)
    dispatcher = Dispatcher(dut)
    receiver = Receiver(dut)
    scan = Scan(dut, roles, unions)
    decides = []
    cocotb.start_soon(decide_cycles(dut, decides))
    jobs = [dci_job(rng, 0, 300, occ_count=len(roles))]
    jobs += [dci_job(rng, entry, 300 + entry) for entry in range(1, len(roles))]
    for job in jobs:
        dispatcher.add(job)

    sent_roles = [role for role in roles if role != "F"]
    await wait_sent(dut, receiver, len(sent_roles), len(roles) * SEND_BUDGET)
    await wait_sent(dut, receiver, len(sent_roles) + 1, 2 * SEND_BUDGET)
    assert scan.starts == 1, f"{scan.starts} scans started for one occasion"
    assert len(decides) == len(roles), f"{len(decides)} of {len(roles)} candidates admitted"
    assert len(receiver.sent) == len(sent_roles), (
        f"{len(receiver.sent)} jobs sent, {len(sent_roles)} expected (roles {roles})"
    )
    for number, (position, (_, data)) in enumerate(
            zip([index for index, role in enumerate(roles) if role != "F"], receiver.sent)):
        want = expected_send(jobs[position], unions.get(position))
        assert data == want, f"job of position {position} ({roles[position]}) sent with " \
            f"other fields: {unpack(data, JOB_FIELDS)} against {unpack(want, JOB_FIELDS)}"

    # Steps while the queue still held the next candidate
    steps = {"sent": [], "follower": []}
    for position in range(1, len(roles) - 1):
        kind = "follower" if roles[position] == "F" else "sent"
        steps[kind].append(decides[position + 1] - decides[position])
    dut._log.info("admission steps in an occasion: sent %s, follower %s cycles",
                  steps["sent"], steps["follower"])
    watchdog.check()
