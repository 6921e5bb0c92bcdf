# ---------------------------------------------------------------------------
# llr_store_env.py : traffic and scoreboard for the channel LLR store
# ---------------------------------------------------------------------------
"""Drives the write port and the three loaders of tmg_llr_store and predicts
every response from the accepted order of accesses and the injected errors."""

from collections import deque

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

PERIOD_NS = 2
RD_LATENCY = 3
ROWS = 256
DATA_W = 96
CODE_W = 104
LOADERS = 3
PORTS = LOADERS + 1
# A waiting port is passed over at most once by each other port
WAIT_BOUND = PORTS - 1

# Hsiao (104,96) code of the store: data bit i has the column of base i // 8
# rotated left by i mod 8, check bit j the unit column j.
SECDED_BASES = [0x07, 0x0B, 0x0D, 0x13, 0x15, 0x19, 0x25, 0x1F, 0x2F, 0x37, 0x3B, 0x3D]


def secded_column(position):
    if position >= DATA_W:
        return 1 << (position - DATA_W)
    base = SECDED_BASES[position // 8]
    shift = position % 8
    return ((base << shift) | (base >> (8 - shift))) & 0xFF


def syndrome_of(positions):
    syndrome = 0
    for position in positions:
        syndrome ^= secded_column(position)
    return syndrome


class StoreBench:
    """Four random requesters around the store and a cycle-exact scoreboard."""

    def __init__(self, dut, rng, write_rate=0.5, load_rate=(0.5,) * LOADERS, budget=100_000):
        self.dut = dut
        self.rng = rng
        self.write_rate = write_rate
        self.load_rate = list(load_rate)
        self.budget = budget
        self.cycle = 0
        self.memory = {}
        self.flips = {}
        self.pending_flips = None
        self.expect = deque()
        self.events = deque()
        self.writes = deque()
        self.loads = [deque() for _ in range(LOADERS)]
        self.wait = [0] * PORTS
        self.max_wait = [0] * PORTS
        self.responses = [0] * LOADERS
        self.event_loaders = [0] * LOADERS
        self.passed_by = [set() for _ in range(PORTS)]
        self.writes_taken = 0
        self.corrected = 0
        self.uncorrectable = 0
        self.running = False
        self.errors = []
        self.arm_request = None
        self.arm_driven = False

    async def start(self):
        dut = self.dut
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        dut.rst_n.value = 0
        self._idle_inputs()
        self._drive_arm(0, 0, 0, 0)
        start_soon(self._clock_loop())
        await self.reset(4)

    def _idle_inputs(self):
        dut = self.dut
        dut.st_wr_valid.value = 0
        dut.st_wr_slot.value = 0
        dut.st_wr_row.value = 0
        dut.st_wr_data.value = 0
        dut.ld_req_valid.value = 0
        dut.ld_req_slot.value = 0
        dut.ld_req_row.value = 0

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # Requests and responses in flight are dropped by the reset, the RAM
        # keeps its contents.
        self.expect.clear()
        self.writes.clear()
        self.loads = [deque() for _ in range(LOADERS)]
        self.wait = [0] * PORTS
        self.passed_by = [set() for _ in range(PORTS)]
        self.dut.st_wr_valid.value = 0
        self.dut.ld_req_valid.value = 0
        # Reset also clears the injection register
        self.arm_request = None
        self.arm_driven = False
        self.pending_flips = None
        self._drive_arm(0, 0, 0, 0)

    # -----------------------------------------------------------------------
    # Scoreboard and drivers, once a cycle
    # -----------------------------------------------------------------------
    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    async def _clock_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            self._sample()
            self._drive()
            self._drive_inject()

    def _sample(self):
        dut = self.dut
        wr_valid = int(dut.st_wr_valid.value)
        wr_ready = int(dut.st_wr_ready.value)
        ld_valid = int(dut.ld_req_valid.value)
        ld_ready = int(dut.ld_req_ready.value)
        accepted = int(wr_valid and wr_ready) + bin(ld_valid & ld_ready).count("1")
        if accepted > 1:
            self.fail(f"{accepted} accesses accepted in one cycle")

        # Waiting times, and the order of grants for the round-robin check
        ports = [(wr_valid, wr_ready)] + [((ld_valid >> i) & 1, (ld_ready >> i) & 1)
                                          for i in range(LOADERS)]
        # Round robin: no port takes two rows while another one waits, and a
        # row is taken in every cycle with a request
        granted = [port for port, (valid, ready) in enumerate(ports) if valid and ready]
        if not granted and any(valid for valid, _ in ports):
            self.fail("requests waiting and no row taken")
        for port, (valid, ready) in enumerate(ports):
            if not valid or ready:
                self.passed_by[port] = set()
                continue
            for other in granted:
                if other in self.passed_by[port]:
                    self.fail(f"port {other} took a second row while port {port} waited")
                self.passed_by[port].add(other)
        for port, (valid, ready) in enumerate(ports):
            if valid and not ready:
                self.wait[port] += 1
                self.max_wait[port] = max(self.max_wait[port], self.wait[port])
            else:
                self.wait[port] = 0

        # Write accepted: the RAM holds the row with the armed flips, and the
        # store reports the injection in the same cycle
        taken = int(dut.inject_taken_pulse.value)
        write_taken = bool(wr_valid and wr_ready)
        if taken != int(write_taken and self.arm_driven):
            self.fail(f"inject_taken_pulse {taken} with write {int(write_taken)} "
                      f"and arm {int(self.arm_driven)}")
        if write_taken:
            address = (int(dut.st_wr_slot.value) << 5) | int(dut.st_wr_row.value)
            self.memory[address] = int(dut.st_wr_data.value)
            flips = []
            if self.arm_driven:
                flips = self.pending_flips
                self.pending_flips = None
                self.arm_driven = False
            self.flips[address] = flips
            self.writes.popleft()
            self.writes_taken += 1

        # Load accepted: the response is due RD_LATENCY cycles later
        for loader in range(LOADERS):
            if (ld_valid >> loader) & 1 and (ld_ready >> loader) & 1:
                slot = (int(dut.ld_req_slot.value) >> (3 * loader)) & 0x7
                row = (int(dut.ld_req_row.value) >> (5 * loader)) & 0x1F
                address = (slot << 5) | row
                self.expect.append((self.cycle + RD_LATENCY, loader, address,
                                    self.memory.get(address), list(self.flips.get(address, []))))
                self.loads[loader].popleft()

        # Responses of this cycle
        rsp_valid = int(dut.ld_rsp_valid.value)
        due = [item for item in self.expect if item[0] == self.cycle]
        self.expect = deque(item for item in self.expect if item[0] != self.cycle)
        if len(due) > 1:
            self.fail("two responses due in one cycle")
        want_valid = (1 << due[0][1]) if due else 0
        if rsp_valid != want_valid:
            self.fail(f"ld_rsp_valid {rsp_valid:03b}, expected {want_valid:03b}")
        event_valid = int(dut.ecc_event_valid.value)
        if not due:
            if event_valid:
                self.fail("ECC event without a response")
            return
        _, loader, address, data, flips = due[0]
        if data is None:
            self.fail(f"read of unwritten row {address}")
            return
        corrected = (int(dut.ld_rsp_corrected.value) >> loader) & 1
        uncorrectable = (int(dut.ld_rsp_uncorrectable.value) >> loader) & 1
        got = (int(dut.ld_rsp_data.value) >> (DATA_W * loader)) & ((1 << DATA_W) - 1)
        syndrome = syndrome_of(flips)
        want_corrected = int(len(flips) == 1)
        want_uncorrectable = int(len(flips) == 2 and syndrome != 0)
        self.responses[loader] += 1
        self.corrected += corrected
        self.uncorrectable += uncorrectable
        if (corrected, uncorrectable) != (want_corrected, want_uncorrectable):
            self.fail(f"row {address} flips {flips}: corrected {corrected} uncorrectable "
                      f"{uncorrectable}, expected {want_corrected} {want_uncorrectable}")
        if not want_uncorrectable and got != data:
            self.fail(f"row {address} flips {flips}: data {got:024x}, expected {data:024x}")
        want_event = want_corrected or want_uncorrectable
        if event_valid != want_event:
            self.fail(f"row {address}: ecc_event_valid {event_valid}, expected {want_event}")
        if want_event and event_valid:
            fields = (int(dut.ecc_event_uncorrectable.value), int(dut.ecc_event_addr.value),
                      int(dut.ecc_event_syndrome.value), int(dut.ecc_event_loader.value))
            if fields != (want_uncorrectable, address, syndrome, loader):
                self.fail(f"row {address}: event (uncorrectable, address, syndrome, loader) "
                          f"{fields}, expected {(want_uncorrectable, address, syndrome, loader)}")
            self.events.append(fields)
            self.event_loaders[loader] += 1

    def _drive(self):
        dut = self.dut
        rng = self.rng
        # A request stays offered, with the same payload, until it is taken.
        # New random requests are made only while running.
        if self.running and not self.writes and rng.random() < self.write_rate:
            self.writes.append((rng.randrange(ROWS), rng.getrandbits(DATA_W)))
        if self.writes:
            address, data = self.writes[0]
            dut.st_wr_valid.value = 1
            dut.st_wr_slot.value = address >> 5
            dut.st_wr_row.value = address & 0x1F
            dut.st_wr_data.value = data
        else:
            dut.st_wr_valid.value = 0
            dut.st_wr_slot.value = rng.randrange(8)
            dut.st_wr_row.value = rng.randrange(32)
            dut.st_wr_data.value = rng.getrandbits(DATA_W)

        valid = 0
        slots = 0
        rows = 0
        for loader in range(LOADERS):
            if (self.running and not self.loads[loader] and self.memory
                    and rng.random() < self.load_rate[loader]):
                self.loads[loader].append(rng.choice(list(self.memory)))
            if self.loads[loader]:
                address = self.loads[loader][0]
                valid |= 1 << loader
            else:
                address = rng.randrange(ROWS)
            slots |= (address >> 5) << (3 * loader)
            rows |= (address & 0x1F) << (5 * loader)
        dut.ld_req_valid.value = valid
        dut.ld_req_slot.value = slots
        dut.ld_req_row.value = rows

    # -----------------------------------------------------------------------
    # Helpers for tests
    # -----------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.check()

    def check(self):
        assert not self.errors, "\n".join(self.errors[:10])
        assert self.cycle < self.budget, f"watchdog: test ran past {self.budget} cycles"

    async def quiesce(self, limit=200):
        """Stops new requests and waits for the offered ones and their responses."""
        self.running = False
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            self.check()
            if not self.writes and not any(self.loads) and not self.expect:
                await self.cycles(1)
                return
        raise AssertionError(f"watchdog: store not quiet within {limit} cycles")

    async def fill(self):
        """Writes every row once through the write port."""
        for address in range(ROWS):
            self.writes.append((address, self.rng.getrandbits(DATA_W)))
        await self.quiesce(limit=4 * ROWS)

    async def write_row(self, address, data):
        self.writes.append((address, data))
        await self.quiesce()

    async def read_row(self, address, loader=0):
        self.loads[loader].append(address)
        await self.quiesce()

    def _drive_arm(self, arm, double, first, second):
        dut = self.dut
        dut.inject_arm.value = arm
        dut.inject_double.value = double
        dut.inject_bit0.value = first
        dut.inject_bit1.value = second

    def _drive_inject(self):
        # Once-mode injection as the error unit and the register file drive
        # it: the arm is high from the cycle after the request until the write
        # that takes it, and low from the cycle after that write.
        if self.arm_request is not None:
            double, first, second = self.arm_request
            self._drive_arm(1, double, first, second)
            flips = [first] + ([second] if double else [])
            flips = [position for position in flips if position < CODE_W]
            if double and first == second:
                flips = []
            self.pending_flips = flips
            self.arm_driven = True
            self.arm_request = None
        elif not self.arm_driven:
            self.dut.inject_arm.value = 0

    async def arm(self, double, first, second):
        """Arms an injection into the next write and waits until it is armed."""
        assert self.arm_request is None and not self.arm_driven
        self.arm_request = (double, first, second)
        await self.cycles(4)

    def injection_pending(self):
        return self.arm_request is not None or self.arm_driven
