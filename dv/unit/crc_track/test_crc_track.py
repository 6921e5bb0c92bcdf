# ---------------------------------------------------------------------------
# test_crc_track.py : distributed CRC trackers against the reference
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from track_model import CRC_BITS, RNTI_BITS, SCRAMBLED_FROM, Entry, TrackModel, rnti_bit
from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int

PATHS = 8
PATH_W = 3
FAST = 32
ENTRY_W = 34
RNTIS = 4
LIST_SIZES = (1, 2, 4, 8)

# Entry fields: {IS_CRC, parity index[4:0], column, RNTI bits of the parity bit}
ENTRY_CRC = ENTRY_W - 1
ENTRY_INDEX = ENTRY_W - 6
ENTRY_COLUMN = RNTIS


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= value << (position * width)
    return word


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------


class TrackBench:
    """Drives the tracker ports cycle by cycle and checks every cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = TrackModel(PATHS, RNTIS)
        self.live = set()
        self.target = [0] * PATHS
        self.job_rnti = [0] * RNTIS
        self.active = False
        self.hold_rate = 0.0
        self.counts = {
            "leaves": 0,
            "checked_kills": 0,
            "crc_kills": 0,
            "mask_kills": 0,
            "mask_clears": 0,
            "min_gap": 0,
            "fin_after_start": 0,
            "full_leaves": 0,
            "full_lists": 0,
            "probe_leaves": 0,
            "jobs_ended": 0,
        }

    async def begin(self):
        dut = self.dut
        dut.start.value = 0
        dut.fin_valid.value = 0
        self.noise(force=True)
        start_clock(dut)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Inputs outside their strobe
    def noise(self, force=False):
        """Random values on every input but the strobes, unless held this cycle."""
        if not force and self.rng.random() < self.hold_rate:
            return
        dut = self.dut
        rng = self.rng
        dut.start_constant.value = rng.getrandbits(CRC_BITS)
        dut.start_scrambled.value = rng.getrandbits(1)
        dut.start_rnti_count.value = rng.getrandbits(3)
        dut.fin_origin.value = rng.getrandbits(PATHS * PATH_W)
        dut.fin_info.value = rng.getrandbits(PATHS * FAST)
        dut.fin_count.value = rng.getrandbits(6)
        dut.fin_entries.value = rng.getrandbits(FAST * ENTRY_W)

    # One cycle and its checks
    async def tick(self, fin=None):
        """Ends the cycle whose inputs are driven, checks it, and drives noise."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await sample()
        kill_valid = to_int(dut.kill_valid)
        assert kill_valid == int(fin is not None), (
            f"kill_valid {kill_valid} in the cycle after {'a' if fin else 'no'} leaf strobe"
        )
        if fin is not None:
            self.check_leaf(*fin)
        elif self.active:
            self.check_alive()
        await FallingEdge(dut.clk)
        dut.start.value = 0
        dut.fin_valid.value = 0
        self.noise()

    def read_accumulator(self, path):
        # No port carries the accumulators, so they are read inside the tracker
        return to_int(self.dut.accumulator_reg[path])

    def check_alive(self):
        word = to_int(self.dut.alive)
        for path in sorted(self.live):
            got = (word >> (path * RNTIS)) & ((1 << RNTIS) - 1)
            want = self.model.alive[path]
            assert got == want, f"slot {path}: alive {got:04b}, expected {want:04b}"

    def check_leaf(self, kill, slots, number):
        mask = to_int(self.dut.kill_mask)
        for path in sorted(slots):
            got = self.read_accumulator(path)
            want = self.model.accumulator[path]
            assert got == want, f"leaf {number}, slot {path}: accumulator {got:06x}, expected {want:06x}"
            assert (mask >> path) & 1 == int(kill[path]), (
                f"leaf {number}, slot {path}: kill {(mask >> path) & 1}, expected {int(kill[path])}"
            )
        self.counts["checked_kills"] += len(slots)

    # Job start
    async def start_job(self, scrambled, rnti_count, constant=None, fold=False):
        """Starts a job; with fold, a leaf fold of random contents meets the start."""
        dut = self.dut
        rng = self.rng
        if constant is None:
            constant = rng.getrandbits(CRC_BITS)
        # Registers past the RNTI count hold stale values
        self.job_rnti = [rng.getrandbits(RNTI_BITS) for _ in range(RNTIS)]
        self.model.start(constant, scrambled, self.job_rnti[:rnti_count] if scrambled else [])
        self.live = {0}
        self.target = [rng.randrange(rnti_count) if scrambled else 0 for _ in range(PATHS)]
        if fold:
            self.noise(force=True)
            dut.fin_valid.value = 1
            dut.fin_count.value = rng.randint(0, FAST)
        dut.start.value = 1
        dut.start_constant.value = constant
        dut.start_scrambled.value = int(scrambled)
        dut.start_rnti_count.value = rnti_count
        self.active = True
        await self.tick()
        mask = ((1 << rnti_count) - 1) if scrambled else 1
        word = to_int(dut.alive)
        for path in range(PATHS if fold else 1):
            got = self.read_accumulator(path)
            assert got == constant, (
                f"slot {path}: accumulator after start {got:06x}, expected {constant:06x}")
            got = (word >> (path * RNTIS)) & ((1 << RNTIS) - 1)
            assert got == mask, f"slot {path}: alive after start {got:04b}, expected {mask:04b}"

    # Leaf strobe
    def port_entry(self, entry):
        scramble = 0
        if entry.is_crc and self.model.scrambled and entry.index >= SCRAMBLED_FROM:
            for number, rnti in enumerate(self.job_rnti):
                scramble |= rnti_bit(rnti, entry.index) << number
        return (
            (int(entry.is_crc) << ENTRY_CRC)
            | ((entry.index & 0x1F) << ENTRY_INDEX)
            | (entry.column << ENTRY_COLUMN)
            | scramble
        )

    async def leaf(self, origin, info, entries, live_after, check_cycle=True):
        """One leaf strobe, then its check cycle unless the caller takes that cycle."""
        dut = self.dut
        rng = self.rng
        count = len(entries)
        number = self.counts["leaves"]
        port_entries = [self.port_entry(entry) for entry in entries]
        port_entries += [rng.getrandbits(ENTRY_W) for _ in range(FAST - count)]
        port_info = []
        for path in range(PATHS):
            # Decisions past the count are noise
            noise = rng.getrandbits(FAST) & ~((1 << count) - 1)
            port_info.append(pack(info[path], 1) | noise)
        dut.fin_valid.value = 1
        dut.fin_origin.value = pack(origin, PATH_W)
        dut.fin_info.value = pack(port_info, FAST)
        dut.fin_count.value = count
        dut.fin_entries.value = pack(port_entries, ENTRY_W)

        alive_before = [self.model.alive[origin[path]] for path in range(PATHS)]
        kill = self.model.leaf(origin, info, entries)
        self.count_leaf(kill, live_after, alive_before, entries)
        self.counts["leaves"] += 1
        await self.tick(fin=(kill, set(live_after), number))

        self.live = {path for path in live_after if not kill[path]}
        if not self.live:
            self.active = False
            self.counts["jobs_ended"] += 1
        if check_cycle:
            await self.tick()

    def count_leaf(self, kill, live_after, alive_before, entries):
        if len(entries) == FAST:
            self.counts["full_leaves"] += 1
        if len(live_after) == PATHS:
            self.counts["full_lists"] += 1
        for path in live_after:
            if kill[path]:
                if self.model.failed[path]:
                    self.counts["crc_kills"] += 1
                else:
                    self.counts["mask_kills"] += 1
            elif self.model.alive[path] != alive_before[path]:
                self.counts["mask_clears"] += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # Leaf contents
    def survivors(self, list_size):
        """Origins of a leaf: the live slots kept in place, or a sort into 0 to n - 1."""
        rng = self.rng
        live = sorted(self.live)
        if rng.random() < 0.3:
            origin = [path if path in self.live else rng.randrange(PATHS) for path in range(PATHS)]
            return origin, set(live)
        candidates = [parent for parent in live for _ in range(2)]
        rng.shuffle(candidates)
        # A sort keeps min(L, 2 x live) survivors, and a smaller count is drawn at times
        kept_count = min(list_size, len(candidates))
        if rng.random() < 0.3:
            kept_count = rng.randint(1, kept_count)
        kept = candidates[:kept_count]
        origin = kept + [rng.randrange(PATHS) for _ in range(PATHS - len(kept))]
        return origin, set(range(len(kept)))

    def random_entries(self, crc_rate):
        rng = self.rng
        roll = rng.random()
        if roll < 0.1:
            count = FAST
        elif roll < 0.2:
            count = 1
        elif roll < 0.22:
            count = 0
        else:
            count = rng.randint(2, FAST - 1)
        entries = []
        for _ in range(count):
            if rng.random() < crc_rate:
                entries.append(Entry(True, rng.randrange(CRC_BITS), 0))
            else:
                column = 0 if rng.random() < 0.05 else rng.getrandbits(CRC_BITS)
                entries.append(Entry(False, rng.getrandbits(5), column))
        return entries

    def probe_entries(self):
        """Every parity bit once, so each accumulator bit reaches the kill."""
        self.counts["probe_leaves"] += 1
        indexes = list(range(CRC_BITS))
        self.rng.shuffle(indexes)
        return [Entry(True, index, 0) for index in indexes]

    def decisions(self, origin, live_after, entries, flip_rate, retarget_rate):
        """Payload bits at random; parity bits agree with the path unless flipped."""
        rng = self.rng
        info = [[rng.getrandbits(1) for _ in entries] for _ in range(PATHS)]
        folded = self.model.folded(origin, info, entries)
        target = [self.target[origin[path]] for path in range(PATHS)]
        for path in live_after:
            for position, entry in enumerate(entries):
                if not entry.is_crc:
                    continue
                bit = (folded[path] >> entry.index) & 1
                if self.model.scrambled and entry.index >= SCRAMBLED_FROM:
                    if rng.random() < retarget_rate:
                        target[path] = rng.randrange(len(self.model.rnti))
                    bit ^= rnti_bit(self.model.rnti[target[path]], entry.index)
                if rng.random() < flip_rate:
                    bit ^= 1
                info[path][position] = bit
        self.target = target
        return info

    async def random_leaf(self, list_size, crc_rate, flip_rate, retarget_rate):
        origin, live_after = self.survivors(list_size)
        if self.rng.random() < 0.08:
            entries = self.probe_entries()
        else:
            entries = self.random_entries(crc_rate)
        info = self.decisions(origin, live_after, entries, flip_rate, retarget_rate)
        await self.leaf(origin, info, entries, live_after)


def gap_cycles(rng):
    """Idle cycles after a leaf's check cycle: often none, sometimes many."""
    roll = rng.random()
    if roll < 0.35:
        return 0
    if roll < 0.8:
        return rng.randint(1, 3)
    return rng.randint(4, 12)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_random_jobs(dut):
    """Random DCI and PBCH jobs, list sizes, origins, entries and strobe timing."""
    rng = seeded_random("test_random_jobs")
    bench = TrackBench(dut, rng)
    await bench.begin()
    watchdog = Watchdog(dut, 120_000)

    for _ in range(600):
        scrambled = rng.random() < 0.6
        rnti_count = rng.randint(1, RNTIS)
        list_size = rng.choice(LIST_SIZES)
        bench.hold_rate = rng.choice((0.0, 0.0, 0.5, 0.9))
        crc_rate = rng.choice((0.1, 0.3, 0.6))
        flip_rate = rng.choice((0.0, 0.0, 0.01, 0.03, 0.1))
        retarget_rate = rng.choice((0.0, 0.1, 0.4))
        await bench.idle(rng.randint(0, 3))
        await bench.start_job(scrambled, rnti_count)
        start_gap = rng.choice((0, 0, 1, 2, 5))
        if start_gap == 0:
            bench.counts["fin_after_start"] += 1
        await bench.idle(start_gap)
        for _ in range(rng.randint(3, 40)):
            await bench.random_leaf(list_size, crc_rate, flip_rate, retarget_rate)
            gap = gap_cycles(rng)
            if not bench.active:
                break
            if gap == 0:
                bench.counts["min_gap"] += 1
            await bench.idle(gap)
        await bench.idle(1)

    watchdog.stop()
    counts = bench.counts
    dut._log.info("leaf counts: %s", counts)
    # The random mix must reach every case that it is meant to check
    for name in ("crc_kills", "mask_kills", "mask_clears", "min_gap", "fin_after_start",
                 "full_leaves", "full_lists", "probe_leaves", "jobs_ended"):
        assert counts[name] >= 10, f"only {counts[name]} {name} in the random mix"


@cocotb.test()
async def test_kill_first_crc(dut):
    """Every path killed at the first parity bit, for each list size and job type."""
    rng = seeded_random("test_kill_first_crc")
    bench = TrackBench(dut, rng)
    await bench.begin()
    watchdog = Watchdog(dut, 8_000)
    bench.hold_rate = 0.0

    for scrambled, parity in ((False, 0), (False, 23), (True, 3), (True, 8), (True, 23)):
        for list_size in LIST_SIZES:
            await bench.start_job(scrambled, 1 if parity >= SCRAMBLED_FROM else rng.randint(1, RNTIS))
            await bench.idle(1)

            # Payload leaves that spread the job over list_size slots
            while len(bench.live) < list_size:
                paths = len(bench.live)
                grow = min(list_size, 2 * paths)
                origin = [path // 2 for path in range(grow)] + [rng.randrange(PATHS) for _ in range(PATHS - grow)]
                entries = [Entry(False, rng.getrandbits(5), rng.getrandbits(CRC_BITS)) for _ in range(rng.randint(1, 4))]
                info = [[rng.getrandbits(1) for _ in entries] for _ in range(PATHS)]
                await bench.leaf(origin, info, entries, set(range(grow)))
                await bench.idle(rng.randint(0, 2))

            # First parity bit, wrong on every path
            origin = list(range(PATHS))
            entries = [Entry(False, rng.getrandbits(5), rng.getrandbits(CRC_BITS)) for _ in range(3)]
            entries.append(Entry(True, parity, 0))
            info = [[rng.getrandbits(1) for _ in entries] for _ in range(PATHS)]
            folded = bench.model.folded(origin, info, entries)
            for path in range(PATHS):
                bit = ((folded[path] >> parity) & 1) ^ 1
                if scrambled and parity >= SCRAMBLED_FROM:
                    bit ^= rnti_bit(bench.model.rnti[0], parity)
                info[path][3] = bit
            await bench.leaf(origin, info, entries, set(range(list_size)))
            assert not bench.live, f"paths {sorted(bench.live)} left after the first parity bit"
            await bench.idle(rng.randint(0, 3))

    watchdog.stop()


@cocotb.test()
async def test_reset_mid_job(dut):
    """Reset in the check cycle or between leaves, strobes during reset, a job right after."""
    rng = seeded_random("test_reset_mid_job")
    bench = TrackBench(dut, rng)
    await bench.begin()
    watchdog = Watchdog(dut, 20_000)

    for trial in range(24):
        bench.hold_rate = 0.0
        await bench.start_job(rng.random() < 0.5, rng.randint(1, RNTIS))
        for _ in range(rng.randint(1, 6)):
            await bench.random_leaf(rng.choice(LIST_SIZES), 0.3, 0.02, 0.1)
            if not bench.active:
                break
            await bench.idle(rng.randint(0, 2))

        # Reset from the check cycle of a leaf on odd trials, between leaves on even ones
        if trial % 2 and bench.active:
            origin, live_after = bench.survivors(PATHS)
            entries = bench.random_entries(0.3)
            info = bench.decisions(origin, live_after, entries, 0.0, 0.0)
            await bench.leaf(origin, info, entries, live_after, check_cycle=False)
        dut.rst_n.value = 0
        for _ in range(rng.randint(1, 5)):
            await RisingEdge(dut.clk)
            await sample()
            assert to_int(dut.kill_valid) == 0, "kill_valid high during reset"
            await FallingEdge(dut.clk)
            # Strobes during reset carry noise and must leave no check behind
            dut.fin_valid.value = rng.getrandbits(1)
            bench.noise(force=True)
        dut.fin_valid.value = 0
        dut.rst_n.value = 1
        bench.active = False

        # A job in the first cycle after reset
        await bench.start_job(rng.random() < 0.5, rng.randint(1, RNTIS))
        for _ in range(rng.randint(2, 8)):
            await bench.random_leaf(rng.choice(LIST_SIZES), 0.3, 0.05, 0.2)
            if not bench.active:
                break
            await bench.idle(rng.randint(0, 2))
        await bench.idle(2)

    watchdog.stop()


@cocotb.test()
async def test_fold_meets_start(dut):
    """A leaf fold in the cycle of a job start, as when the list engine of an
    ended job runs on into the next start: the fold gets no check, every slot
    takes the start's state, and the new job's leaves follow the model."""
    rng = seeded_random("test_fold_meets_start")
    bench = TrackBench(dut, rng)
    await bench.begin()
    watchdog = Watchdog(dut, 40_000)

    for trial in range(80):
        bench.hold_rate = rng.choice((0.0, 0.5))
        await bench.start_job(rng.random() < 0.6, rng.randint(1, RNTIS), fold=trial > 0)
        # A fold never follows another at once, the dropped one included
        await bench.idle(rng.randint(1, 3))
        for _ in range(rng.randint(1, 12)):
            await bench.random_leaf(rng.choice(LIST_SIZES), 0.3, rng.choice((0.0, 0.05, 0.3)), 0.2)
            if not bench.active:
                break
            await bench.idle(rng.randint(0, 2))

    watchdog.stop()
