# ---------------------------------------------------------------------------
# test_cmd_occ.py : occasion scan, decode groups and outcome cache tests
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.triggers import FallingEdge

from cocotb.types import LogicArray

from front_env import AXI_SLVERR, FIELDS, after_edge, cycles, job_result, read
from front_spec import (
    ABORTED, CTRL_HP_ABORT, CTRL_HP_EN, CTRL_NP_EN, ERR_DESC_SLVERR, ERR_OCC, ERR_OCC_VISIBLE,
    ERR_RD_SLVERR, ERR_TERM, HP, KEY_FIELDS, NP, ROLE_FOLLOWER, ROLE_LEADER, SCAN_VISIBLE,
    STATUS_HP_DRAINED, addr, expected_check,
)
from test_cmd import (
    Firmware, OfferMonitor, Source, check_record_writes, check_records, hp_plan, start_env,
)

SEED = 71
CQ_BASE = 0x12_7800_0020
CACHE_WORDS = 48
CACHE_WORD_W = 256
ROB_RESULT_W = FIELDS["RESULT_W"] - FIELDS["Q_STATUS_LSB"]
POOL = (0x1111, 0x2222, 0x3333, 0x4444, 0x5555, 0x6666, 0x7777)
FOLLOW_SEND = 2


# ---------------------------------------------------------------------------
# Occasions
# ---------------------------------------------------------------------------
def member(source, template, rntis, **changes):
    """A candidate with the group key of template and its own RNTIs."""
    desc = source.dci(link=0, rnti_cnt=len(rntis), rnti=tuple(rntis) + (0,) * (4 - len(rntis)))
    for name in KEY_FIELDS:
        setattr(desc, name, getattr(template, name))
    for name, value in changes.items():
        setattr(desc, name, value)
    return desc


def random_occasion(source, rng, count):
    """Candidates of a few keys with overlapping RNTIs, and some that must
    not be grouped: linked, rejected, and equal CCE and size in another
    buffer (two search spaces)."""
    templates = [source.dci(link=0) for _ in range(rng.randint(1, 4))]
    candidates = []
    for _ in range(count):
        template = rng.choice(templates)
        rntis = [rng.choice(POOL) for _ in range(rng.randint(1, 4))]
        choice = rng.random()
        if choice < 0.08:
            desc = member(source, template, rntis, link=1)
        elif choice < 0.14:
            desc = member(source, template, rntis, term=3)
        elif choice < 0.22:
            desc = member(source, template, rntis, in_addr=template.in_addr + 0x100)
        elif choice < 0.28:
            desc = member(source, template, rntis, bp_list=rng.randint(0, 3))
        else:
            desc = member(source, template, rntis)
        candidates.append(desc)
    candidates[0] = member(source, templates[0], [rng.choice(POOL)])
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = count
    return candidates


def roles(firmware, **errors):
    plan = hp_plan(firmware, **errors)
    return [plan[seq]["role"] for seq in sorted(plan)]


class EccMonitor:
    """Counts cache error events and recheck mismatches."""

    def __init__(self, dut):
        self.dut = dut
        self.events = []
        self.internal = 0
        self.taken = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not read(dut.rst_n):
                continue
            if read(dut.cache_ecc_valid):
                self.events.append((read(dut.cache_ecc_uncorrectable), read(dut.cache_ecc_entry),
                                    read(dut.cache_ecc_syndrome)))
            self.internal += read(dut.internal_err_pulse)
            self.taken += read(dut.cache_inject_taken_pulse)


async def scan_times(dut, times):
    """Cycles from each scan's start to its done pulse, with its size."""
    scan = dut.u_cmd.u_scan
    started = None
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        cycle += 1
        if read(dut.rst_n) and read(scan.start):
            started = (cycle, read(scan.start_count))
        if read(dut.rst_n) and read(scan.done_pulse) and started:
            times.append((started[1], cycle - started[0]))
            started = None


async def finish(dut, firmware, total):
    await firmware.wait_records(total)
    await cycles(dut, 50)
    assert len(firmware.records) == total, f"{len(firmware.records)} records, {total} expected"


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_grouping(dut):
    """Random occasions of 2 to 48 candidates, back to back and with normal
    jobs between them: groups by the whole key, a fifth RNTI starting a new
    group, linked, rejected and other-buffer candidates left alone, leaders
    sent with the union and followers completed from the cache with their
    own RNTI filter."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 400000, SEED, sizes=(64, 8, 32), scheduler_delay=(1, 60))
    source = Source(rng)
    times = []
    cocotb.start_soon(scan_times(dut, times))
    await firmware.setup()
    total = 0
    for occasion in range(14):
        count = rng.choice((2, 3, 6, 12, 20, 48)) if occasion else 48
        await firmware.post(HP, random_occasion(source, rng, count))
        total += count
        if rng.random() < 0.5:
            await firmware.post(NP, [source.pbch() for _ in range(rng.randint(1, 3))])
            total = len(firmware.posted[HP]) + len(firmware.posted[NP])
        if rng.random() < 0.5:
            await firmware.drained_fetch(HP)
    total = len(firmware.posted[HP]) + len(firmware.posted[NP])
    await finish(dut, firmware, total)
    check_records(firmware, scheduler)
    plan = roles(firmware)
    followers = plan.count(ROLE_FOLLOWER)
    assert followers >= 40, f"only {followers} followers planned"
    assert len(firmware.followers) >= followers // 3, "few followers copied an outcome"
    scans = [length for _, length, _ in reader.requests[0] if length == 32]
    sizes = sum(desc.occ_cnt for desc, _, visible in firmware.posted[HP]
                if desc.occ_start and expected_check(desc, HP, visible) is None)
    assert len(scans) == sizes, f"{len(scans)} scan reads for occasions of {sizes} candidates"
    records, error = check_record_writes(writer, CQ_BASE, firmware.size["CQ"])
    assert (records, error) == (total, None)
    dut._log.info(f"{total} records, {followers} followers, {len(firmware.followers)} copied")
    full = [cycles_taken for size, cycles_taken in times if size == 48]
    assert full, "no scan of 48 candidates was timed"
    dut._log.info(f"scan of 48 candidates: {max(full)} cycles at most, scans {times}")
    watchdog.check()


@cocotb.test()
async def test_fifth_rnti_splits(dut):
    """Candidates of one key whose RNTIs pass four distinct values start a
    new group, and later ones join the newest group; a leader's job carries
    the union in order of first appearance."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 1)
    source = Source(rng)
    await firmware.setup()
    template = source.dci(link=0)
    lists = ([0x1111, 0x2222], [0x2222, 0x3333], [0x4444, 0x1111], [0x5555],
             [0x1111, 0x1111], [0x6666, 0x7777, 0x2222], [0x6666])
    candidates = [member(source, template, rntis) for rntis in lists]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    await firmware.post(HP, candidates)
    await finish(dut, firmware, len(candidates))
    assert roles(firmware) == [ROLE_LEADER, "follower", "follower", ROLE_LEADER, "follower",
                               ROLE_LEADER, "follower"]
    check_records(firmware, scheduler)
    unions = {job["INDEX"]: (job["RNTI_CNT"], job["RNTI"]) for job in scheduler.jobs}
    assert unions[0] == (4, 0x4444_3333_2222_1111), f"first union {unions[0]}"
    assert unions[3] == (2, 0x1111_5555), f"second union {unions[3]}"
    assert unions[5] == (3, 0x2222_7777_6666), f"third union {unions[5]}"
    assert sorted(unions) == [0, 3, 5], "followers were sent"
    watchdog.check()


@cocotb.test()
async def test_bp_list_in_key(dut):
    """BP_LIST is part of the group key: candidates that differ only in it
    form groups of their own, a value that the list size forbids is
    rejected and left out, and each follower copies BP_EXTRA with the rest
    of its leader's outcome."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 80000, SEED + 20)
    source = Source(rng)
    await firmware.setup()
    template = source.dci(link=0, bp_en=1, list=3, bp_list=0)
    settings = (0, 2, 0, 2, 3, 0, 3, 2)
    candidates = [member(source, template, [POOL[n % 4]], bp_list=value)
                  for n, value in enumerate(settings)]
    # A BP-off member with a BP_LIST that its list size would forbid is
    # accepted, and its raw BP_LIST still takes part in the key
    bp_off = source.dci(link=0, bp_en=0, list=1, bp_list=3)
    candidates += [member(source, bp_off, [POOL[4]]), member(source, bp_off, [POOL[5]])]
    # A list of two with extra attempts is rejected
    candidates.append(member(source, template, [POOL[6]], list=1, bp_list=1))
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    await firmware.post(HP, candidates)
    await finish(dut, firmware, len(candidates))
    assert roles(firmware) == [ROLE_LEADER, ROLE_LEADER, "follower", "follower", ROLE_LEADER,
                               "follower", "follower", "follower", ROLE_LEADER, "follower",
                               "none"]
    statuses = check_records(firmware, scheduler)
    assert statuses.get(0x1A) == 1, f"statuses {statuses}"
    leaders = {job["INDEX"]: job["BP_LIST"] for job in scheduler.jobs}
    assert leaders == {0: 0, 1: 2, 4: 3, 8: 3}, f"jobs sent {leaders}"
    extras = {firmware.records[n]["bp_extra"] for n in range(len(candidates))
              if firmware.records[n]["follower"]}
    assert len(firmware.followers) == 6 and extras != {0}, (
        f"followers {firmware.followers}, BP_EXTRA seen {extras}")
    watchdog.check()


@cocotb.test()
async def test_quant_in_key(dut):
    """QUANT is part of the group key: candidates on one buffer that differ
    only in it form two groups. Every follower of the QUANT 1 group copies
    its leader's Q_SHIFT, a filtered record keeps it, and the QUANT 0 group
    reports 0."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 80000, SEED + 21)
    source = Source(rng)
    await firmware.setup()
    union = (POOL[1], POOL[3], POOL[0], POOL[2])
    for _ in range(200):
        template = source.dci(link=0, quant=0)
        probe = dict(IN_ADDR=template.in_addr, CCE=template.cce, RNTI_CNT=4, QUANT=1,
                     RNTI=sum(value << (16 * slot) for slot, value in enumerate(union)))
        shifted = job_result(probe)
        if shifted["FOUND"] and shifted["Q_SHIFT"]:
            break
    else:
        raise AssertionError("no buffer for which the scheduler model finds an RNTI with a shift")
    settings = (0, 1, 0, 1, 1, 0, 1, 0)
    candidates = [member(source, template, [POOL[n % 4]], quant=value)
                  for n, value in enumerate(settings)]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    await firmware.post(HP, candidates)
    await finish(dut, firmware, len(candidates))
    assert roles(firmware) == [ROLE_LEADER, ROLE_LEADER, "follower", "follower", "follower",
                               "follower", "follower", "follower"]
    check_records(firmware, scheduler)
    leaders = {job["INDEX"]: job["QUANT"] for job in scheduler.jobs}
    assert leaders == {0: 0, 1: 1}, f"jobs sent {leaders}"
    assert len(firmware.followers) == 6, f"followers {firmware.followers}"
    for seq, value in enumerate(settings):
        record = firmware.records[seq]
        want = shifted["Q_SHIFT"] if value else 0
        assert record["q_shift"] == want, (
            f"candidate {seq}: Q_SHIFT {record['q_shift']:#x}, expected {want:#x}")
    filtered = [seq for seq, value in enumerate(settings)
                if value and firmware.records[seq]["status"] == 0x01]
    assert len(filtered) == 3, f"filtered QUANT 1 records {filtered}"
    watchdog.check()


@cocotb.test()
async def test_start_not_grouped(dut):
    """An occasion start that fails a check, whose read fails, or that
    counts descriptors not yet visible leaves its occasion ungrouped; every
    descriptor completes and no scan read is issued."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 2, sizes=(32, 8, 32))
    source = Source(rng)
    await firmware.setup()
    errors = {}
    for case in ("check", "read", "visible"):
        template = source.dci(link=0)
        candidates = [member(source, template, [POOL[n % 3]]) for n in range(5)]
        candidates[0].occ_start = 1
        candidates[0].occ_cnt = 5
        if case == "check":
            candidates[0].term = 3
        if case == "read":
            reader.inject(firmware.base[HP] + 64 * firmware.pi[HP], AXI_SLVERR)
            errors[(HP, len(firmware.posted[HP]))] = ERR_DESC_SLVERR
        if case == "visible":
            candidates[0].occ_cnt = 9
        await firmware.post(HP, candidates)
        await firmware.drained_fetch(HP)
    total = 15
    await finish(dut, firmware, total)
    statuses = check_records(firmware, scheduler, descriptor_errors=errors)
    assert statuses.get(ERR_TERM) == 1 and statuses.get(ERR_DESC_SLVERR) == 1
    assert statuses.get(ERR_OCC_VISIBLE) == 1
    assert not [r for r in reader.requests[0] if r[1] == 32], "a scan read was issued"
    assert len(scheduler.jobs) == 12 and not firmware.followers
    watchdog.check()


@cocotb.test()
async def test_member_with_own_start(dut):
    """Members that carry their own OCC_START start no occasion. One whose
    count fits the descriptors visible at its fetch is grouped like any
    other. One rejected at its fetch with ERR_OCC_VISIBLE keeps the place
    that the scan gave it: its RNTIs stay in its group's union, so a later
    candidate that they push past four values leads a new group, and the
    followers of a rejected leader are decoded alone with their own RNTIs."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 13)
    source = Source(rng)
    await firmware.setup()
    first, second, third = (source.dci(link=0) for _ in range(3))
    candidates = [member(source, first, [0x1111]),
                  member(source, second, [0x2222, 0x3333], occ_start=1, occ_cnt=7),
                  member(source, second, [0x2222]),
                  member(source, third, [0x4444], occ_start=1, occ_cnt=6),
                  member(source, third, [0x5555]),
                  member(source, third, [0x4444, 0x6666]),
                  member(source, second, [0x7777], occ_start=1, occ_cnt=3),
                  member(source, second, [0x1111, 0x6666])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    await firmware.post(HP, candidates)
    await finish(dut, firmware, len(candidates))

    # PI moves once, so member n sees 8 - n descriptors at its fetch
    posted = firmware.posted[HP]
    assert [seen for _, _, seen in posted] == list(range(8, 0, -1))
    checks = [expected_check(desc, HP, seen) for desc, _, seen in posted]
    assert checks == [None, None, None, ERR_OCC_VISIBLE, None, None, ERR_OCC_VISIBLE, None]
    assert roles(firmware) == [ROLE_LEADER, ROLE_LEADER, ROLE_FOLLOWER, ROLE_LEADER,
                               ROLE_FOLLOWER, ROLE_FOLLOWER, ROLE_FOLLOWER, ROLE_LEADER]
    statuses = check_records(firmware, scheduler)
    assert statuses.get(ERR_OCC_VISIBLE) == 2, f"statuses {statuses}"
    first_index = posted[0][1]
    sent = {job["INDEX"] - first_index: (job["RNTI_CNT"], job["RNTI"]) for job in scheduler.jobs}
    assert sorted(sent) == [0, 1, 4, 5, 7], f"jobs sent for {sorted(sent)}"
    assert sent[1] == (3, 0x7777_3333_2222), f"union of the passing member {sent[1]}"
    assert sent[4] == (1, 0x5555) and sent[5] == (2, 0x6666_4444), "followers not decoded alone"
    assert sent[7] == (2, 0x6666_1111), f"union of the new group {sent[7]}"
    assert firmware.followers == [2], f"followers from the cache {firmware.followers}"
    watchdog.check()


@cocotb.test()
async def test_leader_fetch_error(dut):
    """A leader whose second read fails completes with the read error and
    its follower is decoded alone with its own RNTIs; a candidate whose scan
    read fails is left ungrouped."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 3)
    source = Source(rng)
    await firmware.setup()
    first = source.dci(link=0)
    template = source.dci(link=0)
    candidates = [member(source, first, [0x1111]), member(source, template, [0x2222]),
                  member(source, template, [0x3333]), member(source, template, [0x2222]),
                  member(source, first, [0x4444])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = 5
    base = firmware.base[HP] + 64 * firmware.pi[HP]
    reader.inject(base + 64, AXI_SLVERR, length=64)
    reader.inject(base + 256, AXI_SLVERR, length=32)
    errors = {(HP, 1): ERR_DESC_SLVERR}
    await firmware.post(HP, candidates)
    await finish(dut, firmware, 5)
    assert roles(firmware, scan_errors={4}) == [ROLE_LEADER, ROLE_LEADER, "follower", "follower",
                                                 "none"]
    check_records(firmware, scheduler, descriptor_errors=errors, scan_errors={4})
    sent = sorted(job["INDEX"] for job in scheduler.jobs)
    assert sent == [0, 2, 3, 4], f"jobs sent for {sent}"
    assert not firmware.followers
    watchdog.check()


@cocotb.test()
async def test_occasions_back_to_back(dut):
    """Occasion B is scanned while occasion A's leaders wait for their
    results, and A's results arrive late and out of order; every member of
    A keeps the role and union it took at admission."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED + 4, sizes=(64, 8, 64))
    source = Source(rng)
    await firmware.setup()
    scheduler.hold = True
    first = random_occasion(source, rng, 12)
    second = random_occasion(source, rng, 12)
    # B repeats A's keys and buffers, with other RNTIs
    for desc_b, desc_a in zip(second[1:], first[1:]):
        for name in KEY_FIELDS:
            setattr(desc_b, name, getattr(desc_a, name))
    await firmware.post(HP, first)
    await firmware.post(HP, second)
    while len([r for r in reader.requests[0] if r[1] == 32]) < 24:
        await cycles(dut, 10)
    await cycles(dut, 200)
    scheduler.hold = False
    await finish(dut, firmware, 24)
    check_records(firmware, scheduler)
    assert firmware.followers, "no follower copied an outcome"
    watchdog.check()


@cocotb.test()
async def test_abort_in_scan(dut):
    """An abort while the scan's reads are held ends the scan: every
    fetched descriptor completes, the ring drains, and after a new set-up
    an occasion is grouped again."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 5, sizes=(64, 8, 64))
    source = Source(rng)
    await firmware.setup()
    await firmware.post(HP, random_occasion(source, rng, 20))
    while not [r for r in reader.requests[0] if r[1] == 32]:
        await cycles(dut, 1)
    reader.paused[HP] = True
    await cycles(dut, 30)
    await apb.write(addr("CTRL"), CTRL_NP_EN | CTRL_HP_ABORT)
    await cycles(dut, 20)
    reader.paused[HP] = False
    while not await apb.read(addr("STATUS")) & STATUS_HP_DRAINED:
        await cycles(dut, 10)
    fetched = len([r for r in reader.requests[0] if r[1] == 64])
    await finish(dut, firmware, fetched)
    aborted = set()
    for seq in range(fetched):
        desc, _, visible = firmware.posted[HP][seq]
        if expected_check(desc, HP, visible) is None:
            aborted.add((HP, seq))
    firmware.posted[HP] = firmware.posted[HP][:fetched]
    ended = set(range(fetched))
    statuses = check_records(firmware, scheduler, aborted=aborted, no_start=ended)
    assert statuses.get(ABORTED, 0) == len(aborted) and not scheduler.jobs

    # The ring works again, with groups; sequence numbers go on
    await firmware.setup_ring(HP)
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    await firmware.post(HP, random_occasion(source, rng, 16))
    await finish(dut, firmware, fetched + 16)
    check_records(firmware, scheduler, aborted=aborted, no_start=ended)
    assert hp_plan(firmware, no_start=ended).get(fetched + 1, {}).get("role") is not None
    watchdog.check()


@cocotb.test()
async def test_abort_keeps_finished_leader(dut):
    """A leader whose result is in the reorder buffer when its ring is
    aborted (the completion ring is full) keeps it, and its follower
    completes from it; a follower whose leader had no result is aborted."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 6, sizes=(32, 8, 2))
    source = Source(rng)
    firmware.consuming = False
    await firmware.setup()
    scheduler.hold = True
    solo = source.dci(link=0)
    kept = source.dci(link=0)
    lost = source.dci(link=0)
    candidates = [member(source, solo, [0x1111]), member(source, kept, [0x2222]),
                  member(source, kept, [0x3333]), member(source, lost, [0x4444]),
                  member(source, lost, [0x5555])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = 5
    await firmware.post(HP, candidates)
    while len(scheduler.jobs) < 3:
        await cycles(dut, 4)
    # Results of the first two jobs (the start and the kept group's leader)
    scheduler.release(2)
    while len(scheduler.returned) < 2:
        await cycles(dut, 2)
    await cycles(dut, 40)
    await apb.write(addr("CTRL"), CTRL_NP_EN | CTRL_HP_ABORT)
    scheduler.hold = False
    firmware.consuming = True
    while not await apb.read(addr("STATUS")) & STATUS_HP_DRAINED:
        await cycles(dut, 10)
    await finish(dut, firmware, 5)
    check_records(firmware, scheduler, aborted={(HP, 3), (HP, 4)})
    assert firmware.followers == [2], f"followers from the cache {firmware.followers}"
    watchdog.check()


async def cache_write(dut, entry):
    """Waits for the cache write of an entry, then returns at the falling
    edge after the clock edge that writes it, before any read can follow."""
    ram = dut.u_cmd.u_cache.u_ram
    while True:
        await after_edge(dut)
        await FallingEdge(dut.clk)
        if read(ram.ce) and read(ram.we) and read(ram.addr) == entry:
            await after_edge(dut)
            await FallingEdge(dut.clk)
            return


@cocotb.parametrize(upset=["single", "double", "triple"])
@cocotb.test()
async def test_cache_upset(dut, upset):
    """A single-bit upset of a cache entry is corrected and the follower
    copies the outcome; a double-bit upset is uncorrectable and a triple
    upset is miscorrected and caught by the recheck, so in both the follower
    is decoded alone."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 7)
    monitor = EccMonitor(dut)
    source = Source(rng)
    await firmware.setup()
    # The scheduler model finds RNTI 0 of the union, shared by both members
    for _ in range(200):
        template = source.dci(link=0)
        probe = dict(IN_ADDR=template.in_addr, CCE=template.cce, RNTI_CNT=2,
                     RNTI=0x2222_1111)
        result = job_result(probe)
        if result["FOUND"] and result["RNTI_IDX"] == 0:
            break
    else:
        raise AssertionError("no buffer for which the scheduler model finds RNTI 0")
    candidates = [member(source, template, [0x1111]), member(source, template, [0x1111, 0x2222])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = 2
    dut.cache_inject_arm.value = int(upset != "triple")
    dut.inject_bit0.value = 17
    dut.inject_bit1.value = 250
    dut.inject_double.value = int(upset == "double")
    if upset == "triple":
        cocotb.start_soon(flip_three(dut))
    await firmware.post(HP, candidates)
    await finish(dut, firmware, 2)
    dut.cache_inject_arm.value = 0
    fallback = {1} if upset != "single" else set()
    check_records(firmware, scheduler, fallback=fallback)
    if upset == "single":
        assert firmware.followers == [1]
        assert monitor.events == [(0, 0, monitor.events[0][2])] and monitor.events[0][2]
        assert monitor.internal == 0 and monitor.taken == 1
    elif upset == "double":
        assert monitor.events and monitor.events[0][0] == 1 and monitor.internal == 0
        assert monitor.taken == 1
        assert sorted(job["INDEX"] for job in scheduler.jobs) == [0, 1]
    else:
        assert monitor.internal == 1, "recheck mismatch not reported"
        assert monitor.events and monitor.events[-1][0] == 1
        assert sorted(job["INDEX"] for job in scheduler.jobs) == [0, 1]
    watchdog.check()


async def flip_three(dut):
    """Flips three payload bits of cache entry 0 right after it is written,
    which SECDED takes for a single error and corrects wrongly."""
    await cache_write(dut, 0)
    macro = dut.u_cmd.u_cache.u_ram.g_fakeram7_64x256.g_column[0].u_macro
    word = read(macro.mem[0])
    macro.mem[0].value = word ^ (1 << 70) ^ (1 << 80) ^ (1 << 90)


@cocotb.test()
async def test_abort_with_fallback_waiting(dut):
    """A follower sent to decode alone after an uncorrectable cache read is
    offered while the job register holds a normal job and the scheduler
    takes nothing; an abort then keeps the offer up until it is taken, the
    follower completes as ABORTED and its leader keeps its result."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 12)
    offers = OfferMonitor(dut)
    source = Source(rng)
    await firmware.setup()
    for _ in range(200):
        template = source.dci(link=0)
        probe = dict(IN_ADDR=template.in_addr, CCE=template.cce, RNTI_CNT=2,
                     RNTI=0x2222_1111)
        result = job_result(probe)
        if result["FOUND"] and result["RNTI_IDX"] == 0:
            break
    else:
        raise AssertionError("no buffer for which the scheduler model finds RNTI 0")
    candidates = [member(source, template, [0x1111]), member(source, template, [0x1111, 0x2222])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = 2
    dut.cache_inject_arm.value = 1
    dut.inject_bit0.value = 17
    dut.inject_bit1.value = 250
    dut.inject_double.value = 1
    scheduler.hold = True
    await firmware.post(HP, candidates)
    while not scheduler.jobs:
        await cycles(dut, 1)

    # A normal job fills the job register, then the leader's result returns
    scheduler.ready_rate = 0.0
    normal = source.pbch(rnti_cnt=1, e=864)
    assert expected_check(normal, NP, 1) is None
    await firmware.post(NP, [normal])
    while not read(dut.job_valid):
        await cycles(dut, 1)
    scheduler.release(1)

    # The follower's own job waits behind the normal one
    admit = dut.u_cmd.u_admit
    steady = 0
    while steady < 8:
        await cycles(dut, 1)
        offering = read(admit.send_valid) and read(admit.follow_state_reg) == FOLLOW_SEND
        steady = steady + 1 if offering else 0
    offered = offers.offers[-1]
    assert offered["INDEX"] == 1, f"offer of index {offered['INDEX']}, not the follower"

    await apb.write(addr("CTRL"), CTRL_NP_EN | CTRL_HP_ABORT)
    await cycles(dut, 30)
    assert read(admit.send_valid) == 1, "follower offer withdrawn by the abort"
    assert offers.held_aborting >= 30
    dut.cache_inject_arm.value = 0
    scheduler.ready_rate = 0.7
    scheduler.hold = False

    while not await apb.read(addr("STATUS")) & STATUS_HP_DRAINED:
        await cycles(dut, 10)
    await finish(dut, firmware, 3)
    assert not offers.errors, offers.errors[:4]
    assert sorted(job["INDEX"] for job in scheduler.jobs if job["RING"] == HP) == [0, 1]
    check_records(firmware, scheduler, aborted={(HP, 1)})
    watchdog.check()


@cocotb.test()
async def test_reset_in_scan(dut):
    """A reset while scan reads are in flight clears the occasion state; an
    access right after it completes, and a new occasion is grouped from
    sequence number 0."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 8, sizes=(64, 8, 64))
    source = Source(rng)
    await firmware.setup()
    await firmware.post(HP, random_occasion(source, rng, 30))
    while len([r for r in reader.requests[0] if r[1] == 32]) < 6:
        await cycles(dut, 1)
    firmware.task.cancel()
    async with apb.lock:
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await after_edge(dut)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
    value, error, waits = await apb.transfer(addr("HP_CI"), False, setup_now=True)
    assert (value, error, waits) == (0, 0, 0), f"first access after reset: {value, error, waits}"

    memory.data.clear()
    firmware = Firmware(dut, apb, memory, (64, 8, 64))
    scheduler.jobs.clear()
    await firmware.setup()
    await firmware.post(HP, random_occasion(source, rng, 24))
    await finish(dut, firmware, 24)
    check_records(firmware, scheduler)
    assert firmware.followers, "no follower copied an outcome after the reset"
    watchdog.check()


@cocotb.test()
async def test_read_errors_in_occasions(dut):
    """Random scan-read and fetch-read errors inside occasions: a candidate
    whose scan read fails is ungrouped, a start whose fetch fails leaves its
    occasion ungrouped, and a leader whose fetch fails sends its followers
    to decode alone."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED + 9, sizes=(64, 8, 64))
    source = Source(rng)
    await firmware.setup()
    scan_errors = set()
    fetch_errors = {}
    for _ in range(3):
        candidates = random_occasion(source, rng, 16)
        first = len(firmware.posted[HP])
        for offset in range(16):
            address = firmware.base[HP] + 64 * ((firmware.pi[HP] + offset) % firmware.size[HP])
            draw = rng.random()
            if draw < 0.12:
                reader.inject(address, AXI_SLVERR, length=32)
                scan_errors.add(first + offset)
            elif draw < 0.24 or (offset == 0 and draw < 0.4):
                reader.inject(address, AXI_SLVERR, length=64)
                fetch_errors[(HP, first + offset)] = ERR_DESC_SLVERR
        await firmware.post(HP, candidates)
    await finish(dut, firmware, 48)
    check_records(firmware, scheduler, descriptor_errors=fetch_errors, scan_errors=scan_errors)
    plan = hp_plan(firmware, descriptor_errors=fetch_errors, scan_errors=scan_errors)
    assert [seq for seq in scan_errors if plan[seq]["role"] != "none"] == []
    assert fetch_errors and scan_errors
    dut._log.info(f"scan errors {sorted(scan_errors)}, fetch errors {sorted(fetch_errors)}, "
                  f"followers {firmware.followers}")
    watchdog.check()


def found_candidate(source, rng):
    """An ungrouped candidate that the scheduler model finds, with one or
    two RNTIs of its own."""
    for _ in range(200):
        count = rng.randint(1, 2)
        desc = source.dci(link=0, rnti_cnt=count,
                          rnti=tuple(rng.getrandbits(16) | 1 for _ in range(count))
                          + (0,) * (4 - count))
        probe = dict(IN_ADDR=desc.in_addr, CCE=desc.cce, RNTI_CNT=desc.rnti_cnt,
                     RNTI=sum(value << (16 * slot) for slot, value in enumerate(desc.rnti)))
        if expected_check(desc, HP, SCAN_VISIBLE) is None and job_result(probe)["FOUND"]:
            return desc
    raise AssertionError("no candidate that the scheduler model finds")


@cocotb.test()
async def test_occasion_slots_reused(dut):
    """Three occasions of six ungrouped candidates fill a ring of 16 slots,
    so firmware writes the third occasion into slots of the first as soon as
    CI allows. The read client takes few requests, as when LLR reads of
    other jobs fill the DMA, and decode results take hundreds of cycles.
    Every candidate is sent with its own RNTIs and every record reports its
    DCI."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED + 10, sizes=(16, 8, 32), scheduler_delay=(150, 700))
    reader.ready_rate = 0.2
    reader.latency = (2, 30)
    source = Source(rng)
    await firmware.setup()
    occasions = []
    for _ in range(3):
        candidates = [found_candidate(source, rng) for _ in range(6)]
        candidates[0].occ_start = 1
        candidates[0].occ_cnt = len(candidates)
        occasions.append(candidates)
    await firmware.post(HP, occasions[0] + occasions[1])
    await firmware.post(HP, occasions[2])
    slots = [index for _, index, _ in firmware.posted[HP]]
    assert set(slots[12:]) & set(slots[:6]), "no slot of the first occasion was reused"
    await finish(dut, firmware, 18)
    assert roles(firmware) == [ROLE_LEADER] * 18
    statuses = check_records(firmware, scheduler)
    assert statuses == {0x00: 18}, f"statuses {statuses}"
    assert all(record["found"] for record in firmware.records)
    assert len(scheduler.jobs) == 18 and not firmware.followers
    scans = [length for _, length, _ in reader.requests[0] if length == 32]
    assert len(scans) == 18, f"{len(scans)} scan reads for 18 candidates"
    watchdog.check()


@cocotb.test()
async def test_setup_with_starts_in_flight(dut):
    """A disabled ring is set up again while reads of descriptors with
    OCC_START are in flight. Those starts hold nothing on the new ring: CI
    stays at 0 for them, and an occasion posted after the set-up is fetched,
    scanned and completed with CI ending at PI."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 11)
    source = Source(rng)
    skips = []
    cocotb.start_soon(skip_counts(dut, skips))
    await firmware.setup()
    reader.paused[HP] = True
    # Starts with a count of 0 are rejected, so none of them scans
    await firmware.post(HP, [source.dci(occ_start=1, occ_cnt=0) for _ in range(6)])
    while len(reader.requests[0]) < 4:
        await cycles(dut, 2)
    await apb.write(addr("CTRL"), CTRL_NP_EN)
    # A read offered before the write is held until taken, and the reader
    # logs a request just after the edge that takes it
    while read(dut.desc_rd_req_valid) & 1:
        await cycles(dut, 1)
    await cycles(dut, 1)
    in_flight = len(reader.requests[0])
    await apb.write(addr("HP_SIZE"), firmware.size[HP])
    firmware.pi[HP] = 0
    reader.paused[HP] = False
    while len([r for r in firmware.records if r["ring"] == HP]) < in_flight:
        await cycles(dut, 4)
    assert await firmware.ci(HP) == 0, "starts from before the set-up moved CI"

    firmware.posted[HP] = firmware.posted[HP][:in_flight]
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    candidates = [found_candidate(source, rng) for _ in range(5)]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    await firmware.post(HP, candidates)
    await finish(dut, firmware, in_flight + 5)
    statuses = check_records(firmware, scheduler)
    assert statuses == {ERR_OCC: in_flight, 0x00: 5}, f"statuses {statuses}"
    assert roles(firmware)[in_flight:] == [ROLE_LEADER] * 5
    assert await firmware.ci(HP) == 5
    assert len(skips) == in_flight, f"{len(skips)} starts counted off, {in_flight} in flight"
    watchdog.check()


async def skip_counts(dut, cycles_seen):
    """Cycles in which a start read from before a set-up arrives, which is
    counted off instead of holding CI."""
    fetch = dut.u_cmd.u_fetch_hp
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        cycle += 1
        if read(dut.rst_n) and read(fetch.fetched_start) and not read(fetch.hold_push):
            cycles_seen.append(cycle)


# ---------------------------------------------------------------------------
# Leaders without an outcome
# ---------------------------------------------------------------------------
class CacheReads:
    """Entries read from the outcome cache RAM."""

    def __init__(self, dut):
        self.ram = dut.u_cmd.u_cache.u_ram
        self.entries = []
        cocotb.start_soon(self._run(dut))

    async def _run(self, dut):
        while True:
            await FallingEdge(dut.clk)
            if read(dut.rst_n) and read(self.ram.ce) and not read(self.ram.we):
                self.entries.append(read(self.ram.addr))


def unknown_contents(dut):
    """Sets every word of the outcome cache and of the high-priority result
    memory to X, as after power-up."""
    cache = dut.u_cmd.u_cache.u_ram.g_fakeram7_64x256.g_column[0].u_macro
    for word in range(CACHE_WORDS):
        cache.mem[word].value = LogicArray("X" * CACHE_WORD_W)
    results = dut.u_cmd.u_rob_hp.u_result.g_registers
    for entry in range(16):
        results.mem[entry].value = LogicArray("X" * ROB_RESULT_W)


def found_template(source, rnti):
    """A candidate whose decode the scheduler model reports as found with
    its one RNTI."""
    for _ in range(200):
        template = source.dci(link=0)
        probe = dict(IN_ADDR=template.in_addr, CCE=template.cce, RNTI_CNT=1, RNTI=rnti)
        if job_result(probe)["FOUND"]:
            return template
    raise AssertionError("no buffer for which the scheduler model finds its RNTI")


def without_outcome(source, templates):
    """Eight members whose leaders at positions 1, 3 and 5 have no outcome:
    rejected with ERR_OCC_VISIBLE, a failed fetch, a failed decode. Each is
    followed by one member that lists RNTI 0x2222. The leader at position 0
    has an outcome, which position 7 copies."""
    first, second, third, fourth = templates
    candidates = [member(source, first, [0x1111]),
                  member(source, second, [0x3333], occ_start=1, occ_cnt=8),
                  member(source, second, [0x2222]),
                  member(source, third, [0x4444]),
                  member(source, third, [0x5555, 0x2222]),
                  member(source, fourth, [0x6666]),
                  member(source, fourth, [0x2222, 0x7777]),
                  member(source, first, [0x1111])]
    candidates[0].occ_start = 1
    candidates[0].occ_cnt = len(candidates)
    return candidates


async def post_without_outcome(firmware, reader, scheduler, candidates, errors, decode_errors):
    first = len(firmware.posted[HP])
    size = firmware.size[HP]
    fetch_slot = (firmware.pi[HP] + 3) % size
    decode_slot = (firmware.pi[HP] + 5) % size
    reader.inject(firmware.base[HP] + 64 * fetch_slot, AXI_SLVERR, length=64)
    scheduler.errors[(HP, decode_slot)] = ERR_RD_SLVERR
    errors[(HP, first + 3)] = ERR_DESC_SLVERR
    decode_errors[(HP, first + 5)] = ERR_RD_SLVERR
    await firmware.post(HP, candidates)
    return first


@cocotb.test()
async def test_leader_without_outcome(dut):
    """Followers of a leader without a decode outcome are decoded alone
    with their own RNTIs, and the cache is not read for them. The leader is
    rejected with ERR_OCC_VISIBLE, its fetch fails, or its decode ends with
    a read error. The first occasion starts with the outcome cache and the
    reorder buffer's results unknown. Before the second one, an occasion of
    leaders that find RNTI 0x2222 leaves clean words at the same positions,
    which a follower must not take. No cache event is raised."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 150000, SEED + 14, sizes=(64, 8, 64))
    monitor = EccMonitor(dut)
    reads = CacheReads(dut)
    source = Source(rng)
    unknown_contents(dut)
    await firmware.setup()
    templates = [found_template(source, 0x1111)] + [found_template(source, 0x2222)
                                                     for _ in range(3)]
    errors = {}
    decode_errors = {}

    # Unknown contents
    start = await post_without_outcome(firmware, reader, scheduler,
                                       without_outcome(source, templates), errors, decode_errors)
    await finish(dut, firmware, 8)
    assert set(reads.entries) == {0}, f"cache entries read {reads.entries}"

    # Clean words of an older occasion at positions 1, 3 and 5
    older = [member(source, source.dci(link=0), [0x1111])] + [
        member(source, templates[position // 2 + 1] if position % 2 else source.dci(link=0),
               [0x2222]) for position in range(1, 6)]
    older[0].occ_start = 1
    older[0].occ_cnt = len(older)
    await firmware.post(HP, older)
    await finish(dut, firmware, 14)
    reads.entries.clear()
    second = await post_without_outcome(firmware, reader, scheduler,
                                        without_outcome(source, templates), errors,
                                        decode_errors)
    await finish(dut, firmware, 22)
    assert set(reads.entries) == {0}, f"cache entries read {reads.entries}"

    plan = roles(firmware, descriptor_errors=errors)
    for first in (start, second):
        assert plan[first + 1:first + 7] == [ROLE_LEADER, ROLE_FOLLOWER] * 3, plan
    older_plan = plan[8:14]
    assert older_plan.count(ROLE_LEADER) == 6, f"older occasion roles {older_plan}"
    statuses = check_records(firmware, scheduler, descriptor_errors=errors,
                             decode_errors=decode_errors)
    assert statuses.get(ERR_OCC_VISIBLE) == 2 and statuses.get(ERR_DESC_SLVERR) == 2
    assert statuses.get(ERR_RD_SLVERR) == 2, f"statuses {statuses}"
    assert firmware.followers == [start + 7, second + 7], f"copied {firmware.followers}"
    stale = [firmware.records[8 + position] for position in (1, 3, 5)]
    assert all(record["found"] and record["rnti"] == 0x2222 for record in stale), stale
    alone = {job["INDEX"] - firmware.posted[HP][first][1] for first in (start, second)
             for job in scheduler.jobs if 0 <= job["INDEX"] - firmware.posted[HP][first][1] < 8}
    assert {2, 4, 6} <= alone, f"followers sent alone {sorted(alone)}"
    assert monitor.events == [] and monitor.internal == 0, f"cache events {monitor.events}"
    watchdog.check()
