# ---------------------------------------------------------------------------
# test_top_scan_disable.py : occasion scan paused by a ring disable
# ---------------------------------------------------------------------------
import collections

import cocotb
from cocotb.triggers import FallingEdge

from occasion import member, share_buffer
from tb.defs import D
from tb.env import run
from tb.firmware import ENABLE_BIT
from test_top_ring_stop import RING_NAMES, STROBE_ENABLES, PinMaster, RingStopTest, StopCheck
from tmg_model.layout import RING_HP

SCAN_BEATS = 2
# (K, E, aggregation level) of the candidates
SHAPES = ((40, 108, 1), (48, 108, 1), (56, 216, 2), (64, 216, 2))
NOISE_ES_N0_DB = 1.0
RNTI_POOL = 6
START_LIMIT = 2000
# cycles after the enable within which the scan must have read the whole occasion
RESUME_LIMIT = 20_000
# cycles after the last scan beat within which CI must pass the start
RELEASE_LIMIT = 4000
# The register is sampled in the setup phase of a read, which ends one edge
# before the access phase, and CI can move at the earliest at the edge that
# takes the last scan beat, so that beat ends at least two edges before.
CI_READ_LAG = 2


# ===========================================================================
# Scan paused by a disable
# ===========================================================================
class ScanDisable(RingStopTest):
    """A fresh high-priority ring and an occasion of 16 to 48 candidates from
    slot 0, in decode groups of DCIs that the model decodes and of noise,
    with a read latency of 10 to 60 cycles. HP_EN is cleared 0 to 60 cycles
    after the start descriptor's read is offered, 0 to 24 cycles after the
    first scan read is offered, or 200 and 400 cycles after the start read,
    and set again 0 to 200 cycles later, while firmware polls HP_CI at the
    pins. No read of the ring is offered in between, every slot is fetched
    once in ring order and scanned once, every candidate gets the model's
    record, and HP_CI stays at the start until the scan has had every beat."""

    max_cycles = 600_000
    read_latency = (10, 60)
    ready_low = 0.0
    # (read that the disable is placed after, cycles after its offer)
    gaps = ([("start", gap) for gap in range(0, 61, 3)]
            + [("first scan", gap) for gap in range(0, 25, 3)]
            + [("start", gap) for gap in (200, 400)])

    async def begin(self, irq_enable=0):
        self.check = StopCheck(self.env)
        self.pins = PinMaster(self.env, self.check)
        self.figures = collections.defaultdict(list)
        await self.fw.setup(hp_size=self.hp_size, np_size=self.np_size, cq_size=64,
                            irq_enable=irq_enable)

    async def scenario(self):
        await self.begin()
        self.ar_pauses(self.ready_low)
        self.tally = collections.Counter()
        rng = self.env.rng
        count = len(self.gaps)
        pauses = [round(200 * number / (count - 1)) for number in range(count)]
        rng.shuffle(pauses)
        for number, ((anchor, gap), pause) in enumerate(zip(self.gaps, pauses)):
            low = rng.randint(*self.read_latency)
            latency = (low, rng.randint(low, self.read_latency[1]))
            await self.round(number, anchor, gap, pause, rng.randint(16, 48), latency)
        self.ar_pauses(0.0)
        self.env.memory.read_latency = self.read_latency

        tally = self.tally
        self.logger.info(
            f"SCAN DISABLE ARREADY low {self.ready_low:.0%}: {tally['rounds']} rounds; "
            f"{tally['reissued']} with scan reads offered after the enable that had not "
            f"completed before the disable, {tally['crossed']} with scan reads offered both "
            f"before and after the disable, {tally['paused']} with scan reads offered while "
            f"disabled, {tally['whole after']} with the whole scan after the disable, "
            f"{tally['whole before']} with the whole scan before it")
        if not tally["reissued"] or not tally["crossed"]:
            raise AssertionError(f"{tally['reissued']} rounds with scan reads after the enable "
                                 f"and {tally['crossed']} with a scan crossing the disable, the "
                                 "sweep misses the case")
        self.report()
        await self.env.finish()

    # -------------------------------------------------------------------------
    # Occasion
    # -------------------------------------------------------------------------
    def occasion(self, size, what):
        """Candidates on three to six LLR buffers, each buffer a noise-free
        DCI or noise. Every candidate lists one or two RNTIs of a small pool,
        so groups fill to four RNTIs and new groups of one key start."""
        rng, jobs, fw = self.env.rng, self.jobs, self.fw
        pool = [jobs.rnti() for _ in range(RNTI_POOL)]
        bases = []
        for index in range(rng.randint(3, 6)):
            K, E, level = rng.choice(SHAPES)
            shape = dict(cce=2 * index, agg=level, list_log2=rng.choice((0, 1)))
            if index % 2 == 0:
                base = jobs.dci(K, E, rntis=[pool[0]], tx_rnti=rng.choice(pool),
                                label=f"{what}: DCI on buffer {index}", **shape)
            else:
                base = jobs.noise(K, E, NOISE_ES_N0_DB, rntis=[pool[0]],
                                  label=f"{what}: noise on buffer {index}", **shape)
            share_buffer(fw, [base])
            bases.append(base)

        candidates = [member(jobs, bases[0], [bases[0].rnti], label=f"{what}: start")]
        for position in range(1, size):
            base = rng.choice(bases)
            rntis = rng.sample(pool, rng.randint(1, 2))
            candidates.append(member(jobs, base, rntis, label=f"{base.label}, position "
                                     f"{position}, RNTIs {[hex(r) for r in rntis]}"))
        candidates[0].desc.occ_start = 1
        candidates[0].desc.occ_cnt = size
        return candidates

    # -------------------------------------------------------------------------
    # Round
    # -------------------------------------------------------------------------
    def scan_reads(self, mark, what):
        scans = []
        for read in self.check.ring_reads(RING_HP, mark, descriptors=False):
            if read.descriptor:
                continue
            if read.beats != SCAN_BEATS or read.offset:
                raise AssertionError(f"{what}: read of slot {read.slot} with {read.beats} beats "
                                     f"at offset {read.offset} is neither a fetch nor a scan")
            scans.append(read)
        return scans

    async def fail(self, text):
        # an access returns in the read-only phase, where the pins cannot be released
        await FallingEdge(self.env.dut.clk)
        raise AssertionError(text)

    async def poll(self, pins, mark, size, what):
        """Reads HP_CI; a value past the start needs every scan beat taken."""
        value = await pins.read(D.REG_HP_CI)
        edge = pins.last_edge
        if value:
            done = {read.slot for read in self.scan_reads(mark, what)
                    if 0 <= read.done <= edge - CI_READ_LAG}
            if len(done) < size:
                await self.fail(f"{what}: HP_CI read {value} at edge {edge} with {len(done)} of "
                                f"{size} slots scanned")
            if self.released is None:
                self.released = edge
        self.polls += 1
        self.highest = max(self.highest, value)
        return value

    def anchor_edge(self, anchor, mark, what):
        if anchor == "start":
            return self.check.offer_edge(RING_HP, 0, mark)
        scans = self.scan_reads(mark, what)
        return scans[0].offered if scans else None

    async def round(self, number, anchor, gap, pause, size, latency):
        fw, check = self.fw, self.check
        what = (f"round {number}, occasion of {size}, latency {latency[0]} to {latency[1]}, "
                f"disable {gap} cycles after the {anchor} read, enable {pause} cycles later")
        check.label = what
        self.env.memory.read_latency = latency
        await self.renew(RING_HP)
        occasion = self.occasion(size, what)
        for job in occasion:
            fw.stage(RING_HP, job)
        mark = check.mark()
        self.polls = 0
        self.highest = 0
        self.released = None
        enable = ENABLE_BIT[RING_HP]

        async with self.pins as pins:
            await pins.publish(RING_HP)
            published = check.cycle
            anchored = None
            while anchored is None:
                await pins.idle()
                anchored = self.anchor_edge(anchor, mark, what)
                if check.cycle - published > START_LIMIT:
                    raise AssertionError(f"{what}: no {anchor} read to place the disable after")

            # disable
            disable_setup = anchored + gap + 1
            while pins.next_setup + 1 < disable_setup:
                await self.poll(pins, mark, size, what)
            await pins.write(D.REG_CTRL, fw.ctrl & ~enable, strb=STROBE_ENABLES,
                             setup_edge=disable_setup)
            fw.ctrl &= ~enable
            disable_edge = pins.last_edge
            await pins.idle()
            cause, edge = check.last_stop(RING_HP)
            if cause != "disable" or edge != disable_edge:
                raise AssertionError(f"{what}: stop seen as {cause} at edge {edge}, the disable "
                                     f"ends its access phase at edge {disable_edge}")

            # enable
            enable_setup = disable_edge + pause + 1
            while pins.next_setup + 1 < enable_setup:
                await self.poll(pins, mark, size, what)
            await pins.write(D.REG_CTRL, fw.ctrl | enable, strb=STROBE_ENABLES,
                             setup_edge=enable_setup)
            fw.ctrl |= enable
            enable_edge = pins.last_edge

            # CI held until the scan ends
            last_beat = None
            while self.released is None:
                await self.poll(pins, mark, size, what)
                scans = self.scan_reads(mark, what)
                finished = {read.slot for read in scans if read.done >= 0}
                if last_beat is None and len(finished) >= size:
                    last_beat = max(read.done for read in scans)
                if last_beat is None and check.cycle - enable_edge > RESUME_LIMIT:
                    await self.fail(f"{what}: {len(finished)} of {size} slots scanned "
                                    f"{RESUME_LIMIT} cycles after the enable")
                if last_beat is not None and check.cycle - last_beat > RELEASE_LIMIT:
                    await self.fail(f"{what}: HP_CI still 0 {RELEASE_LIMIT} cycles after the "
                                    "last scan beat")

        await fw.wait_records(100_000)
        self.all_done(mark, what)
        self.check_reads(mark, occasion, what, disable_edge, enable_edge)

    def check_reads(self, mark, occasion, what, disable_edge, enable_edge):
        size = len(occasion)
        reads = self.check.ring_reads(RING_HP, mark)
        self.check_fetches(RING_HP, reads, occasion, what)
        if len(reads) != size:
            raise AssertionError(f"{what}: {len(reads)} descriptor reads for {size} slots")

        scans = self.scan_reads(mark, what)
        slots = sorted(read.slot for read in scans)
        if slots != list(range(size)):
            raise AssertionError(f"{what}: scan reads of slots {slots}, each of 0 to {size - 1} "
                                 "expected once")
        before = [read for read in scans if read.offered <= disable_edge]
        after = [read for read in scans if read.offered > enable_edge]
        paused = len(scans) - len(before) - len(after)
        late = [read for read in before if read.done > disable_edge]
        fetched = sum(read.offered <= disable_edge for read in reads)
        records = [job.notes["predicted"] for job in occasion]
        followers = sum(record.follower for record in records)
        found = sum(record.found for record in records)

        tally = self.tally
        tally["rounds"] += 1
        tally["reissued"] += bool(after)
        tally["crossed"] += bool(before) and len(before) < size
        tally["paused"] += bool(paused)
        tally["whole after"] += not before
        tally["whole before"] += len(before) == size
        self.stop_figures(f"{RING_NAMES[RING_HP]} scan", scans + reads, disable_edge)
        self.logger.info(f"{what}: disable at edge {disable_edge}, enable at {enable_edge}; "
                         f"scan reads {len(before)} before the disable "
                         f"({len(late)} completing after it), {paused} while disabled and "
                         f"{len(after)} after the enable; fetches {fetched} before the disable; "
                         f"HP_CI read {self.polls} times, past the start at edge "
                         f"{self.released}, {self.highest} at most; {followers} followers, "
                         f"{found} found")


class ScanDisablePaused(ScanDisable):
    """The same with ARREADY low 80 % of the time."""

    ready_low = 0.8


@cocotb.test()
async def scan_disable_ready(dut):
    await run(ScanDisable)


@cocotb.test()
async def scan_disable_paused(dut):
    await run(ScanDisablePaused)
