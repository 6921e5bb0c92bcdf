# ---------------------------------------------------------------------------
# test_top_setup_scan.py : occasion starts around a ring set-up
# ---------------------------------------------------------------------------
import collections
import dataclasses

import cocotb

from tb.defs import D
from tb.env import run
from tb.firmware import ENABLE_BIT, OFF_CI, OFF_PI, RING_REG
from test_top_ring_stop import STROBE_ENABLES
from test_top_scan_disable import ScanDisable
from tmg_model import block as model_block
from tmg_model.layout import Record, RING_HP

START_LIMIT = 2000
QUIET_LIMIT = 4000
# cycles for every record of a round
RECORD_LIMIT = 200_000
NEW_COUNT = (3, 5)
# A scan whose last beat lands this close to the set-up edge may or may not
# have ended before it, so both groupings are accepted.
SETUP_SLACK = 2
# idle cycles between the last ring read and a late set-up
SETUP_MARGIN = 16


@dataclasses.dataclass
class Occasion:
    first: int
    jobs: list
    fetched: int = 0
    scanned: int = 0
    last_beat: int = -1
    grouping: str = ""
    dropped: int = 0

    @property
    def slots(self):
        return range(self.first, self.first + len(self.jobs))


# ===========================================================================
# Occasions cut by a set-up
# ===========================================================================
class SetupScan(ScanDisable):
    """A fresh high-priority ring with two or three occasions of 3 to 8
    candidates made visible by one PI write, read with a latency of 60 to
    120 cycles. HP_EN is cleared 0 to 60 cycles after the first scan read
    is offered, then HP_CI is read and BASE_LO written again with its own
    base, either at once or 16 cycles after every read of the ring has
    completed. The ring is enabled 0 to 300 cycles later and 3 to 5 new
    candidates are posted from slot 0. An occasion whose scan had not read
    every slot before the set-up is decoded candidate by candidate. Where
    the scan had read it all and HP_CI had passed its start, the start keeps
    the model's record, and the later members keep their groups up to the
    first that the block had not taken at the set-up and are decoded alone
    from there on."""

    max_cycles = 2_000_000
    read_latency = (60, 120)
    ready_low = 0.0
    gaps = tuple(range(0, 61, 4))

    async def scenario(self):
        await self.begin()
        self.scratch = model_block.BlockModel(memory=self.fw.model.memory,
                                              units=self.fw.model.units)
        self.tally = collections.Counter()
        rng = self.env.rng
        for number, gap in enumerate(self.gaps):
            for at_once in (True, False):
                await self.round(number, gap, at_once, rng.randint(0, 300))

        tally = self.tally
        self.logger.info(
            f"SETUP SCAN: {tally['rounds']} rounds, {tally['waiting']} with a start fetched "
            f"before the set-up and not yet scanned, {tally['cut']} with a scan cut by the "
            f"disable, {tally['whole']} occasions scanned whole before the set-up, "
            f"{tally['ungrouped']} occasions ungrouped, {tally['taken']} with HP_CI past the start "
            f"before the set-up, {tally['dropped']} scanned whole with a predicted follower "
            f"decoded alone, {tally['followers']} follower records before the set-up")
        if not tally["waiting"]:
            raise AssertionError("no round fetched a start before the set-up without scanning "
                                 "it, the sweep misses the case")
        if not tally["cut"]:
            raise AssertionError("no round cut a scan with the disable")
        self.report()
        await self.env.finish()

    # -------------------------------------------------------------------------
    # Expected records
    # -------------------------------------------------------------------------
    def alone(self, entry):
        """The record of a candidate decoded with its own RNTIs only."""
        scratch, model = self.scratch, self.fw.model
        scratch.unit_values = dict(model.unit_values)
        scratch.scl_enable = model.scl_enable
        desc = entry.job.desc
        base = Record(ring=entry.ring, seq=entry.seq, tag=desc.tag)
        return scratch.member_record(base, desc, scratch.decode(desc, desc.job_rntis()))

    def regroup(self, occasions, first_seq, fetched):
        """Drops the records of slots never fetched and makes every occasion
        that the set-up cut ungrouped, or either way when it is too close."""
        expected = self.env.scoreboard.expected[RING_HP]
        while expected and ((expected[-1].seq - first_seq) & 0xFFFF) >= fetched:
            expected.pop()
        self.fw.model.rings[RING_HP].seq = (first_seq + fetched) & 0xFFFF

        by_seq = {entry.seq: entry for entry in expected}
        for occasion in occasions:
            for slot in occasion.slots:
                entry = by_seq.get((first_seq + slot) & 0xFFFF)
                if entry is None or (occasion.grouping == "taken" and slot == occasion.first):
                    continue
                ungrouped = self.alone(entry)
                if occasion.grouping != "ungrouped":
                    entry.alternatives = [ungrouped]
                    continue
                entry.record = ungrouped
                entry.leader_seq = None
                entry.outcome = None

    def ring_reads_done(self, mark):
        return all(read.done >= 0 for read in self.check.ring_reads(RING_HP, mark, False))

    def classify(self, occasions, mark, disable_edge, setup_edge, ci_read, what):
        reads = self.check.ring_reads(RING_HP, mark)
        scans = self.scan_reads(mark, what)
        for occasion in occasions:
            slots = occasion.slots
            occasion.fetched = sum(read.slot in slots for read in reads
                                   if read.offered <= disable_edge)
            mine = [read for read in scans if read.slot in slots]
            occasion.scanned = sum(read.offered <= disable_edge for read in mine)
            late = [read for read in mine if read.offered > disable_edge]
            if late:
                raise AssertionError(f"{what}: scan read of slot {late[0].slot} offered at edge "
                                     f"{late[0].offered}, after the disable at {disable_edge}")
            occasion.last_beat = max((read.done for read in mine), default=-1)
            if not occasion.fetched or occasion.scanned < len(slots):
                occasion.grouping = "ungrouped"
            elif occasion.last_beat > setup_edge + SETUP_SLACK:
                occasion.grouping = "ungrouped"
            elif occasion.last_beat >= setup_edge - SETUP_SLACK:
                occasion.grouping = "either"
            elif ci_read > occasion.first:
                occasion.grouping = "taken"
            else:
                # CI still on the start: it may be taken in the cycles up to the set-up
                occasion.grouping = "either"
        fetched = sum(read.offered <= disable_edge for read in reads)
        return fetched

    # -------------------------------------------------------------------------
    # Round
    # -------------------------------------------------------------------------
    def occasions(self, what):
        rng, fw = self.env.rng, self.fw
        occasions = []
        first = 0
        for number in range(rng.randint(2, 3)):
            jobs = self.occasion(rng.randint(3, 8), f"{what}, occasion {number}")
            for job in jobs:
                fw.stage(RING_HP, job)
            occasions.append(Occasion(first, jobs))
            first += len(jobs)
        return occasions

    def new_jobs(self, what):
        rng, jobs, fw = self.env.rng, self.jobs, self.fw
        new = []
        for index in range(rng.randint(*NEW_COUNT)):
            if index % 2:
                job = jobs.noise(48, 108, 1.0, label=f"{what}: new noise {index}", agg=1,
                                 cce=index)
            else:
                job = jobs.dci(56, 216, label=f"{what}: new DCI {index}", agg=2, cce=index)
            fw.stage(RING_HP, job)
            new.append(job)
        return new

    async def round(self, number, gap, at_once, pause):
        fw, check, env = self.fw, self.check, self.env
        rng = env.rng
        low = rng.randint(*self.read_latency)
        env.memory.read_latency = (low, rng.randint(low, self.read_latency[1]))
        what = (f"round {number}, disable {gap} cycles after the first scan read, set-up "
                f"{'at once' if at_once else 'after the reads'}, enable {pause} cycles later, "
                f"latency {env.memory.read_latency}")
        check.label = what
        await self.renew(RING_HP)
        occasions = self.occasions(what)
        mark = check.mark()
        first_seq = fw.model.rings[RING_HP].seq
        state = fw.rings[RING_HP]
        first_reg = RING_REG[RING_HP]
        enable = ENABLE_BIT[RING_HP]

        async with self.pins as pins:
            await pins.publish(RING_HP)
            published = check.cycle
            anchored = None
            while anchored is None:
                await pins.idle()
                scans = self.scan_reads(mark, what)
                anchored = scans[0].offered if scans else None
                if check.cycle - published > START_LIMIT:
                    raise AssertionError(f"{what}: no scan read to place the disable after")

            # disable
            await pins.write(D.REG_CTRL, fw.ctrl & ~enable, strb=STROBE_ENABLES,
                             setup_edge=anchored + gap + 1)
            fw.ctrl &= ~enable
            disable_edge = pins.last_edge
            await pins.idle()
            cause, edge = check.last_stop(RING_HP)
            if cause != "disable" or edge != disable_edge:
                raise AssertionError(f"{what}: stop seen as {cause} at edge {edge}, the disable "
                                     f"ends its access phase at edge {disable_edge}")

            # set-up
            if not at_once:
                waited = check.cycle
                while not self.ring_reads_done(mark):
                    await pins.idle()
                    if check.cycle - waited > QUIET_LIMIT:
                        raise AssertionError(f"{what}: ring reads still open {QUIET_LIMIT} "
                                             "cycles after the disable")
                for _ in range(SETUP_MARGIN):
                    await pins.idle()
            ci_read = await pins.read(first_reg + OFF_CI)
            await pins.write(first_reg, state.base & 0xFFFFFFFF)
            setup_edge = pins.last_edge
            state.pi = 0
            state.ci_seen = 0

        # expected records
        waited = check.cycle
        while not self.ring_reads_done(mark):
            await env.cycles(1)
            if check.cycle - waited > QUIET_LIMIT:
                raise AssertionError(f"{what}: ring reads still open {QUIET_LIMIT} cycles after "
                                     "the set-up")
        self.ci_read = ci_read
        fetched = self.classify(occasions, mark, disable_edge, setup_edge, ci_read, what)
        self.regroup(occasions, first_seq, fetched)

        for offset in (OFF_PI, OFF_CI):
            value = await fw.read_reg(first_reg + offset)
            if value:
                raise AssertionError(f"{what}: register {first_reg + offset:#05x} reads {value} "
                                     "after the set-up")
        await env.cycles(pause)
        await fw.write_ctrl(fw.ctrl | enable)
        enable_edge = env.monitor.cycle

        # new descriptors from slot 0
        new = self.new_jobs(what)
        new_seq = fw.model.rings[RING_HP].seq
        await fw.publish(RING_HP)
        await fw.wait_records(RECORD_LIMIT)
        self.all_done(mark, what)
        ci = await fw.read_reg(first_reg + OFF_CI)
        if ci != len(new):
            raise AssertionError(f"{what}: HP_CI reads {ci} after {len(new)} new descriptors")
        self.check_round(occasions, new, mark, first_seq, new_seq, fetched, disable_edge,
                         setup_edge, enable_edge, what)

    def check_round(self, occasions, new, mark, first_seq, new_seq, fetched, disable_edge,
                    setup_edge, enable_edge, what):
        reads = self.check.ring_reads(RING_HP, mark)
        old = [job for occasion in occasions for job in occasion.jobs]
        self.check_fetches(RING_HP, reads[:fetched], old, what + ", before the set-up")
        self.check_fetches(RING_HP, reads[fetched:], new, what + ", after the set-up")
        if len(reads) != fetched + len(new):
            raise AssertionError(f"{what}: {len(reads) - fetched} descriptor reads after the "
                                 f"set-up for {len(new)} new descriptors")

        # one record each, none of a cut occasion a follower
        matched = {entry.seq: record for entry, record in self.env.scoreboard.matched[RING_HP]}
        followers = 0
        for occasion in occasions:
            dropped = None
            for position, slot in enumerate(occasion.slots[:occasion.fetched]):
                record = matched.get((first_seq + slot) & 0xFFFF)
                if record is None:
                    raise AssertionError(f"{what}: no record for slot {slot} fetched before the "
                                         "set-up")
                followers += record.follower
                if record.follower and occasion.grouping == "ungrouped":
                    raise AssertionError(f"{what}: slot {slot} of an occasion cut by the set-up "
                                         "has a FOLLOWER record")

                # members are admitted in ring order, so once one has lost its group at the
                # set-up every later one has too
                predicted = occasion.jobs[position].notes["predicted"]
                if occasion.grouping == "ungrouped":
                    continue
                if predicted.follower and not record.follower and dropped is None:
                    dropped = slot
                    occasion.dropped += 1
                elif record.follower and dropped is not None:
                    raise AssertionError(f"{what}: slot {slot} is a follower after slot "
                                         f"{dropped} of its occasion was decoded alone")
        for position, job in enumerate(new):
            if (new_seq + position) & 0xFFFF not in matched:
                raise AssertionError(f"{what}: no record for new descriptor {position}")

        late = [read for read in self.scan_reads(mark, what) if read.offered > disable_edge]
        if late:
            raise AssertionError(f"{what}: scan read of slot {late[0].slot} offered at edge "
                                 f"{late[0].offered}, after the disable at {disable_edge}")

        tally = self.tally
        tally["rounds"] += 1
        waiting = [occasion for occasion in occasions
                   if occasion.fetched and not occasion.scanned]
        tally["waiting"] += bool(waiting)
        tally["cut"] += any(0 < occasion.scanned < len(occasion.jobs) for occasion in occasions)
        for occasion in occasions:
            tally["whole"] += occasion.grouping != "ungrouped"
            tally["ungrouped"] += occasion.grouping == "ungrouped"
            tally["taken"] += occasion.grouping == "taken"
            tally["dropped"] += occasion.dropped
        tally["followers"] += followers
        scans = self.scan_reads(mark, what)
        self.stop_figures("HP set-up", scans + reads[:fetched], disable_edge)
        shapes = [(len(occasion.jobs), occasion.fetched, occasion.scanned, occasion.grouping)
                  for occasion in occasions]
        self.logger.info(f"{what}: HP_CI read {self.ci_read} in the set-up's last access before it")
        self.logger.info(f"{what}: disable at edge {disable_edge}, set-up at {setup_edge}, "
                         f"enable at {enable_edge}; {fetched} fetched before the disable; "
                         f"occasions (size, fetched, scanned, grouping) {shapes}; "
                         f"{len(waiting)} starts fetched and not scanned; {followers} followers; "
                         f"{len(new)} new records")


@cocotb.test()
async def setup_scan(dut):
    await run(SetupScan)
