# ---------------------------------------------------------------------------
# test_cmd.py : command processor tests through the register file
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.triggers import FallingEdge

from front_env import (
    AXI_DECERR, AXI_SLVERR, JOB_FIELDS, RESULT_FIELDS, Apb, DescReader, Memory, RecordWriter,
    Scheduler, Watchdog, after_edge, cycles, error_result, job_result, pack, read, reset,
    start_clock, unpack,
)
from front_spec import (
    ABORTED, CHECK_CODES, CTRL_HP_ABORT, CTRL_HP_EN, CTRL_NP_ABORT, CTRL_NP_EN, DCI,
    ERR_DESC_DECERR, ERR_DESC_SLVERR, HP, IRQ_FATAL, IRQ_HP_DRAINED, IRQ_NP_DRAINED, IRQ_RECORD,
    NP, PBCH, RING_REGS, STATUS_CQ_FULL, STATUS_FATAL, STATUS_HALTED, STATUS_HP_ABORTING,
    STATUS_HP_BUSY, STATUS_HP_DRAINED, STATUS_NP_BUSY, STATUS_NP_DRAINED, UCI, UNSUPPORTED,
    ROLE_FOLLOWER, ROLE_LEADER, ROLE_NONE, Descriptor, addr, expected_check, filter_outcome,
    has_decode_outcome, own_rntis, parse_record, plan_occasions,
)

SEED = 23
ROB_DEPTH = {HP: 16, NP: 4}
RING_NAME = {HP: "HP", NP: "NP"}
HP_BASE = 0x12_3400_0000
NP_BASE = 0x12_5600_0040
CQ_BASE = 0x12_7800_0020
QUANT_SEED = 0x51A7


# ---------------------------------------------------------------------------
# Descriptors
# ---------------------------------------------------------------------------
class Source:
    """Descriptor generator with unique buffer addresses."""

    def __init__(self, rng):
        self.rng = rng
        self.count = 0
        # QUANT has a generator of its own, so the other fields of every
        # test keep their earlier values
        self.quant_rng = random.Random(QUANT_SEED)

    def _common(self):
        self.count += 1
        rng = self.rng
        fields = dict(
            tag=rng.getrandbits(16),
            in_addr=0x40_0000_0000 + self.count * 0x1000 + rng.getrandbits(8),
            link_addr=rng.getrandbits(40),
            cce=rng.getrandbits(8),
            agg=rng.choice((1, 2, 4, 8, 16)),
            rnti=tuple(rng.getrandbits(16) for _ in range(4)),
            list=rng.getrandbits(2),
            bp_iter=rng.randint(1, 63),
            bp_scale=rng.randint(1, 16),
            term=rng.randint(0, 2),
        )
        # Extra BP attempts only where the list size allows them
        fields["bp_list"] = rng.randint(0, 3) if fields["list"] >= 2 else 0
        fields["quant"] = self.quant_rng.getrandbits(1)
        return fields

    def dci(self, **changes):
        rng = self.rng
        fields = self._common()
        log2n = rng.randint(6, 9)
        k = rng.randint(36, min(164, 1 << log2n))
        fields.update(type=DCI, log2n=log2n, k=k, e=rng.randint(k, 8192),
                      bp_en=rng.getrandbits(1), rnti_cnt=rng.randint(1, 4),
                      link=rng.getrandbits(1))
        fields.update(changes)
        return Descriptor(**fields)

    def pbch(self, **changes):
        fields = self._common()
        fields.update(type=PBCH, log2n=9, k=56, e=self.rng.choice((864, 56, 8192)),
                      bp_en=self.rng.getrandbits(1), rnti_cnt=self.rng.getrandbits(3))
        fields.update(changes)
        return Descriptor(**fields)

    def uci(self, **changes):
        rng = self.rng
        fields = self._common()
        fields.update(type=UCI, log2n=10, k=rng.randint(12, 300), e=1024,
                      out_addr=rng.getrandbits(36) << 4, rnti_cnt=rng.getrandbits(3))
        fields.update(changes)
        return Descriptor(**fields)

    def faulty(self, ring):
        """A descriptor aimed at one field check, or with random fields."""
        rng = self.rng
        make = self.dci if ring == HP else rng.choice((self.pbch, self.uci))
        choice = rng.randrange(16)
        if choice == 0:
            return make(type=rng.choice((0, 4, 7, 15, DCI if ring == NP else PBCH, UCI)))
        if choice == 1:
            return make(log2n=rng.choice((0, 4, 11, 15)))
        if choice == 2:
            return make(k=rng.choice((0, 11, 35, 165, 1707, 2047, 55, 57)))
        if choice == 3:
            return make(e=rng.choice((0, 8193, 16383)))
        if choice == 4:
            return make(log2n=5)
        if choice == 5:
            return make(e=rng.randint(1, 35))
        if choice == 6:
            return self.uci(log2n=rng.choice((5, 6)), k=rng.randint(30, 1706),
                            e=rng.randint(60, 8192))
        if choice == 7:
            return make(occ_start=1, occ_cnt=rng.choice((0, 49, 63)))
        if choice == 8:
            return make(rnti_cnt=rng.choice((0, 5, 7)))
        if choice == 9:
            return make(term=3)
        if choice == 10:
            return make(bp_en=1, **rng.choice(({"bp_iter": 0}, {"bp_scale": 0},
                                               {"bp_scale": rng.randint(17, 31)},
                                               {"bp_list": rng.randint(1, 3),
                                                "list": rng.randint(0, 1)})))
        if choice == 11:
            return make(link=1)
        if choice == 12:
            return self.uci(out_addr=(rng.getrandbits(36) << 4) | rng.randint(1, 15))
        if choice == 13:
            # UCI with two code blocks near the rule's edges
            return self.uci(k=rng.randint(360, 1706), e=rng.randint(1000, 8192),
                            log2n=rng.randint(9, 10))
        if choice == 14:
            return make(bp_en=0, bp_iter=0, bp_scale=rng.choice((0, 20)),
                        bp_list=rng.randint(0, 3), list=rng.randint(0, 1))
        return Descriptor(
            type=rng.randint(0, 4), occ_start=rng.getrandbits(1), link=rng.getrandbits(1),
            bp_en=rng.getrandbits(1), term=rng.getrandbits(2), list=rng.getrandbits(2),
            log2n=rng.randint(4, 11), tag=rng.getrandbits(16), k=rng.getrandbits(11),
            e=rng.getrandbits(14), bp_iter=rng.getrandbits(6), bp_scale=rng.getrandbits(5),
            bp_list=rng.getrandbits(2),
            rnti_cnt=rng.getrandbits(3), occ_cnt=rng.getrandbits(6), cce=rng.getrandbits(8),
            agg=rng.getrandbits(5), rnti=tuple(rng.getrandbits(16) for _ in range(4)),
            in_addr=0x50_0000_0000 + self.count * 0x1000, link_addr=rng.getrandbits(40),
            out_addr=rng.getrandbits(40), quant=self.quant_rng.getrandbits(1))


def expected_job(desc, ring, index, seq):
    """Job bus fields of an accepted descriptor, from the descriptor itself.
    A high-priority job carries no output address, because a DCI candidate
    has none."""
    return dict(
        RING=ring, ROB=seq % ROB_DEPTH[ring], TYPE=desc.type, LOG2N=desc.log2n, K=desc.k, E=desc.e,
        LIST=desc.list, BP_EN=desc.bp_en, BP_ITER=desc.bp_iter, BP_SCALE=desc.bp_scale,
        TERM=desc.term, RNTI_CNT=desc.rnti_cnt,
        RNTI=sum(value << (16 * slot) for slot, value in enumerate(desc.rnti)),
        OCC_START=desc.occ_start if ring == HP else 0, OCC_CNT=desc.occ_cnt, LINK=desc.link,
        CCE=desc.cce, AGG=desc.agg, IN_ADDR=desc.in_addr, LINK_ADDR=desc.link_addr,
        OUT_ADDR=desc.out_addr if ring == NP else 0, INDEX=index, BP_LIST=desc.bp_list,
        QUANT=desc.quant if desc.type in (DCI, PBCH) else 0,
    )


# ---------------------------------------------------------------------------
# Firmware
# ---------------------------------------------------------------------------
class Firmware:
    """Rings in memory, set up and served over APB."""

    def __init__(self, dut, apb, memory, sizes, bases=(HP_BASE, NP_BASE, CQ_BASE)):
        self.dut = dut
        self.apb = apb
        self.memory = memory
        self.base = {HP: bases[0], NP: bases[1], "CQ": bases[2]}
        self.size = {HP: sizes[0], NP: sizes[1], "CQ": sizes[2]}
        self.pi = {HP: 0, NP: 0}
        self.posted = {HP: [], NP: []}
        self.cq_ci = 0
        self.phase = 1
        self.records = []
        self.consuming = True
        self.task = None

    async def setup_ring(self, ring):
        name = RING_NAME[ring] if ring != "CQ" else "CQ"
        base_lo, base_hi, size, _, _ = RING_REGS[name]
        await self.apb.write(addr(base_lo), self.base[ring] & 0xFFFFFFFF)
        await self.apb.write(addr(base_hi), self.base[ring] >> 32)
        await self.apb.write(addr(size), self.size[ring])
        if ring == "CQ":
            self.memory.write(self.base["CQ"], bytes(32 * self.size["CQ"]))
            self.cq_ci = 0
            self.phase = 1
        else:
            self.pi[ring] = 0

    async def setup(self, enable=CTRL_HP_EN | CTRL_NP_EN):
        for ring in (HP, NP, "CQ"):
            await self.setup_ring(ring)
        await self.apb.write(addr("CTRL"), enable)
        self.task = cocotb.start_soon(self._consume())

    async def ci(self, ring):
        return await self.apb.read(addr(RING_REGS[RING_NAME[ring]][4]))

    async def post(self, ring, descriptors):
        """Writes descriptors at PI and then advances PI once."""
        size = self.size[ring]
        assert len(descriptors) <= size - 1
        while True:
            used = (self.pi[ring] - await self.ci(ring)) % size
            if used + len(descriptors) <= size - 1:
                break
            await cycles(self.dut, 8)
        visible = len(descriptors)
        for desc in descriptors:
            index = self.pi[ring]
            self.memory.write(self.base[ring] + 64 * index, desc.to_bytes())
            self.posted[ring].append((desc, index, visible))
            visible -= 1
            self.pi[ring] = (index + 1) % size
        await self.apb.write(addr(RING_REGS[RING_NAME[ring]][3]), self.pi[ring])

    async def drained_fetch(self, ring):
        """Waits until every posted descriptor of the ring has been read."""
        while await self.ci(ring) != self.pi[ring]:
            await cycles(self.dut, 4)

    async def _consume(self):
        while True:
            await cycles(self.dut, 3)
            if not self.consuming:
                continue
            moved = False
            while True:
                slot = self.base["CQ"] + 32 * self.cq_ci
                data = self.memory.read(slot, 32)
                if (data[0] & 1) != self.phase:
                    break
                self.records.append(parse_record(data))
                self.cq_ci += 1
                if self.cq_ci == self.size["CQ"]:
                    self.cq_ci = 0
                    self.phase ^= 1
                moved = True
            if moved:
                await self.apb.write(addr("CQ_CI"), self.cq_ci)

    async def wait_records(self, count):
        while len(self.records) < count:
            await cycles(self.dut, 8)


# ---------------------------------------------------------------------------
# Checks
# ---------------------------------------------------------------------------
ZERO_FIELDS = ("found", "follower", "rnti", "rnti_idx", "engine", "bp_iters", "bp_class",
               "retried", "metric", "bp_extra", "q_shift", "leader", "payload", "reserved")


def hp_plan(firmware, descriptor_errors=(), scan_errors=(), no_start=()):
    fetch_errors = {seq for ring, seq in descriptor_errors if ring == HP}
    return plan_occasions(firmware.posted[HP], fetch_errors, scan_errors, no_start)


def check_records(firmware, scheduler, aborted=(), descriptor_errors=(), fetched=None,
                  scan_errors=(), no_start=(), fallback=(), decode_errors=(), has_uci=False):
    """Compares every record with the descriptor of its ring and sequence
    number, and with the occasion plan of section 5.3. decode_errors holds
    the status of jobs that the scheduler ends without an outcome. Returns
    the number of records of each status."""
    seen = {HP: 0, NP: 0}
    statuses = {}
    plan = hp_plan(firmware, descriptor_errors, scan_errors, no_start)
    outcomes = {}
    firmware.followers = []
    jobs = {(job["RING"], job["INDEX"], job["IN_ADDR"]): job for job in scheduler.jobs}
    for record in firmware.records:
        ring = record["ring"]
        seq = record["seq"]
        assert seq == seen[ring], f"ring {ring}: record seq {seq}, expected {seen[ring]}"
        seen[ring] += 1
        desc, index, visible = firmware.posted[ring][seq]
        statuses[record["status"]] = statuses.get(record["status"], 0) + 1
        context = f"ring {ring} seq {seq} index {index}"
        role = plan[seq]["role"] if ring == HP else ROLE_NONE
        assert record["reserved"] == 0, f"{context}: reserved bits set"
        if (ring, seq) in aborted:
            assert record["status"] == ABORTED, f"{context}: status {record['status']:#x}, aborted"
            expected_tag = 0 if (ring, seq) in descriptor_errors else desc.tag
            assert record["tag"] == expected_tag
            for name in ZERO_FIELDS:
                assert record[name] == 0, f"{context}: {name} of an aborted record"
            continue
        if (ring, seq) in descriptor_errors:
            code = descriptor_errors[(ring, seq)]
            assert record["status"] == code, f"{context}: {record['status']:#x}, read error"
            assert record["tag"] == 0
            for name in ZERO_FIELDS:
                assert record[name] == 0
            continue
        assert record["tag"] == desc.tag, f"{context}: tag {record['tag']:#x}, {desc.tag:#x}"
        status = expected_check(desc, ring, visible, has_uci)
        if status is not None:
            assert record["status"] == status, (
                f"{context}: status {record['status']:#x}, expected {status:#x}")
            for name in ZERO_FIELDS:
                assert record[name] == 0, f"{context}: {name} in a record without a result"
            assert (ring, index, desc.in_addr) not in jobs, f"{context}: rejected job was sent"
            continue
        job = jobs.get((ring, index, desc.in_addr))
        own = own_rntis(desc)
        if role == ROLE_FOLLOWER:
            leader = plan[seq]["leader"]
            outcome = outcomes.get(leader)
            if has_decode_outcome(outcome) and seq not in fallback:
                # The follower copies its leader's outcome and is never sent
                assert job is None, f"{context}: follower was sent to the scheduler"
                want = filter_outcome(outcome, own)
                want.update(follower=1, leader=firmware.posted[HP][leader][1])
                firmware.followers.append(seq)
                for name, value in want.items():
                    assert record[name] == value, (
                        f"{context}: follower {name} {record[name]:#x}, expected {value:#x}")
                continue
        assert job is not None, f"{context}: accepted job never reached the scheduler"
        want = expected_job(desc, ring, index, seq)
        if role == ROLE_LEADER:
            union = plan[seq]["group"]["union"]
            want.update(RNTI=sum(value << (16 * slot) for slot, value in enumerate(union)),
                        RNTI_CNT=len(union))
        for name, value in want.items():
            assert job[name] == value, f"{context}: job field {name} {job[name]:#x}, {value:#x}"
        result = job_result(want)
        if (ring, seq) in decode_errors:
            result = error_result(decode_errors[(ring, seq)])
        if role == ROLE_LEADER:
            outcomes[seq] = result
        expected = filter_outcome(result, own) if ring == HP else filter_outcome(result, [])
        if ring == NP:
            expected.update(rnti_idx=result["RNTI_IDX"], rnti=result["RNTI"],
                            status=result["STATUS"], found=result["FOUND"],
                            payload=result["PAYLOAD"])
        for name in ("status", "found", "follower", "rnti", "rnti_idx", "engine", "bp_iters",
                     "bp_class", "retried", "metric", "bp_extra", "q_shift", "leader",
                     "payload"):
            assert record[name] == expected[name], (
                f"{context}: {name} {record[name]:#x}, expected {expected[name]:#x}")
    if fetched is not None:
        assert seen == fetched, f"records per ring {seen}, descriptors fetched {fetched}"
    return statuses


def check_record_writes(writer, cq_base, cq_size):
    """Every record is a two-beat body with the previous phase, then after
    its response the first word again with the new phase."""
    log = writer.log
    position = 0
    slot = 0
    phase = 1
    records = 0
    while position < len(log):
        entry = log[position]
        assert entry[0] == "req" and entry[3] == 2, f"record {records}: expected a body, {entry}"
        assert entry[2] == cq_base + 32 * slot, f"record {records}: body at {entry[2]:#x}"
        body = log[position:position + 4]
        if len(body) < 4:
            break
        assert [item[0] for item in body] == ["req", "beat", "beat", "rsp"], f"body {body}"
        low, high = body[1], body[2]
        assert low[3] == 0xFFFF and high[3] == 0xFFFF and high[4] == 1 and low[4] == 0
        assert low[2] & 1 == phase ^ 1, f"record {records}: body written with the new phase"
        if body[3][2] != 0:
            return records, "body error"
        tail = log[position + 4:position + 7]
        if len(tail) < 3:
            break
        assert [item[0] for item in tail] == ["req", "beat", "rsp"], f"phase write {tail}"
        request, beat, response = tail[0], tail[1], tail[2]
        assert request[3] == 1 and request[2] == entry[2], f"phase request {request}"
        assert request[1] > body[3][1], "phase write requested before the body response"
        assert beat[3] == 0x000F and beat[4] == 1, f"phase beat strobes {beat[3]:#x}"
        assert beat[2] >> 32 == 0
        assert beat[2] & 0xFFFFFFFE == low[2] & 0xFFFFFFFE, "phase word differs from the body"
        assert beat[2] & 1 == phase, f"record {records}: phase {beat[2] & 1}, expected {phase}"
        position += 7
        records += 1
        if response[2] != 0:
            return records, "phase error"
        slot += 1
        if slot == cq_size:
            slot = 0
            phase ^= 1
    return records, None


async def start_env(dut, budget, seed, sizes=(16, 8, 32), scheduler_delay=(1, 40)):
    dut.rst_n.value = 0
    for name in ("cache_inject_arm", "inject_double", "inject_bit0", "inject_bit1"):
        getattr(dut, name).value = 0
    dut.uci_ready.value = 1
    await start_clock(dut)
    rng = random.Random(seed)
    watchdog = Watchdog(dut, budget)
    memory = Memory()
    apb = Apb(dut)
    reader = DescReader(dut, memory, rng)
    writer = RecordWriter(dut, memory, rng)
    scheduler = Scheduler(dut, rng, delay=scheduler_delay)
    await reset(dut)
    firmware = Firmware(dut, apb, memory, sizes)
    return rng, watchdog, memory, apb, reader, writer, scheduler, firmware


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_field_checks(dut):
    """Descriptors aimed at every field check, valid jobs and random fields
    on both rings; each record's status is computed from the
    specification's check table."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED)
    source = Source(rng)
    await firmware.setup()

    total = 0
    for batch in range(40):
        for ring in (HP, NP):
            count = rng.randint(1, 6)
            descriptors = []
            for _ in range(count):
                if rng.random() < 0.6:
                    descriptors.append(source.faulty(ring))
                elif ring == HP:
                    descriptors.append(source.dci())
                else:
                    descriptors.append(rng.choice((source.pbch, source.uci))())
            # An occasion start that counts the batch, or one more
            if ring == HP and rng.random() < 0.4:
                descriptors[0] = source.dci(occ_start=1,
                                            occ_cnt=min(48, count + rng.choice((0, 0, 1, 5))))
            await firmware.post(ring, descriptors)
            total += count
        for ring in (HP, NP):
            await firmware.drained_fetch(ring)

    await firmware.wait_records(total)
    await cycles(dut, 50)
    statuses = check_records(firmware, scheduler)
    missing = [code for code in CHECK_CODES + [UNSUPPORTED, 0x00, 0x01] if code not in statuses]
    assert not missing, f"status codes never produced: {[hex(code) for code in missing]}"
    records, error = check_record_writes(writer, CQ_BASE, firmware.size["CQ"])
    assert (records, error) == (total, None)
    assert len(firmware.records) == total
    dut._log.info(f"{total} records, statuses {sorted((hex(k), v) for k, v in statuses.items())}")
    watchdog.check()


@cocotb.test()
async def test_bp_list_check(dut):
    """Check 11 with every BP_LIST, list size and BP_EN on DCI and PBCH: a
    BP job with extra attempts and L of 1 or 2 is rejected, BP_LIST is
    ignored with BP off and on UCI jobs, and an accepted job carries its
    BP_LIST to the scheduler."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 120000, SEED + 12)
    source = Source(rng)
    await firmware.setup()
    cases = {HP: [], NP: []}
    for bp_en in (0, 1):
        for bp_list in range(4):
            for list_log2 in range(4):
                fields = dict(bp_en=bp_en, bp_list=bp_list, list=list_log2, link=0)
                cases[HP].append(source.dci(**fields))
                cases[NP].append(source.pbch(**fields))
    cases[NP] += [source.uci(bp_en=1, bp_list=3, list=0), source.uci(bp_en=0, bp_list=1, list=1)]
    rejected = sum(1 for ring in cases for desc in cases[ring]
                   if expected_check(desc, ring, 64) == 0x1A)
    assert rejected == 12, f"{rejected} descriptors aimed at check 11"
    for ring in (HP, NP):
        for start in range(0, len(cases[ring]), 4):
            await firmware.post(ring, cases[ring][start:start + 4])
    total = len(cases[HP]) + len(cases[NP])
    await firmware.wait_records(total)
    await cycles(dut, 50)
    statuses = check_records(firmware, scheduler)
    assert statuses.get(0x1A) == 12, f"statuses {statuses}"
    sent = sorted(job["BP_LIST"] for job in scheduler.jobs if job["BP_EN"] and job["LIST"] >= 2)
    assert sent == sorted([0, 1, 2, 3] * 4), f"BP_LIST of accepted BP jobs {sent}"
    watchdog.check()


def uci_edges(source):
    """UCI descriptors on the edges of the code-block rule: the two-block
    thresholds of A and E, the CRC length change at A = 20, odd A, and
    K_r + n_PC against N and E_r."""
    cases = []
    for a, e, log2n in ((1012, 1030, 10), (1013, 1030, 10), (1013, 1036, 10), (1013, 1035, 10),
                        (359, 1088, 9), (360, 1088, 9), (360, 1087, 9), (360, 1087, 8),
                        (360, 1088, 8), (361, 1088, 8), (361, 1094, 8), (361, 1095, 8),
                        (19, 28, 5), (19, 27, 5), (20, 31, 5), (20, 30, 5), (21, 32, 5),
                        (22, 32, 5), (12, 21, 5), (12, 20, 5), (1706, 8192, 10),
                        (1706, 1716, 10), (1706, 1718, 10), (1023, 1046, 10), (1023, 1045, 10),
                        (512, 2048, 9), (501, 1022, 9), (502, 1023, 10), (753, 1536, 9),
                        (1013, 8192, 9), (1014, 1050, 10)):
        cases.append(source.uci(k=a, e=e, log2n=log2n))
    return cases


@cocotb.test()
async def test_uci_code_block_edges(dut):
    """The code-block rule on both sides of each of its edges."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 9)
    source = Source(rng)
    await firmware.setup()
    cases = uci_edges(source)
    outcomes = {expected_check(desc, NP, 1) for desc in cases}
    assert outcomes == {0x16, UNSUPPORTED}, f"edge cases give {outcomes}"
    for start in range(0, len(cases), 6):
        await firmware.post(NP, cases[start:start + 6])
    await firmware.wait_records(len(cases))
    await cycles(dut, 50)
    statuses = check_records(firmware, scheduler)
    assert statuses.get(0x16, 0) and statuses.get(UNSUPPORTED, 0)
    watchdog.check()


@cocotb.test()
async def test_results_out_of_order(dut):
    """Results return in random order from both rings with backpressure
    everywhere; records of each ring stay in ring order, written in two
    steps, across several passes of a small completion ring."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 300000, SEED + 1, sizes=(32, 8, 7), scheduler_delay=(1, 120))
    source = Source(rng)
    await firmware.setup()
    await apb.write(addr("IRQ_ENABLE"), IRQ_RECORD)

    posted = 0
    while posted < 300:
        ring = HP if rng.random() < 0.7 else NP
        count = rng.randint(1, 5)
        make = source.dci if ring == HP else source.pbch
        await firmware.post(ring, [make() for _ in range(count)])
        posted += count
        await cycles(dut, rng.randint(0, 20))

    await firmware.wait_records(posted)
    await cycles(dut, 50)
    check_records(firmware, scheduler)
    records, error = check_record_writes(writer, CQ_BASE, firmware.size["CQ"])
    assert (records, error) == (posted, None)
    assert read(dut.irq) == 1, "RECORD interrupt not raised"
    assert await apb.read(addr("IRQ_STATUS")) & IRQ_RECORD
    assert await apb.read(addr("CQ_PI")) == posted % firmware.size["CQ"]
    assert len(scheduler.jobs) == posted
    watchdog.check()


@cocotb.test()
async def test_ready_waits_for_valid(dut):
    """A scheduler that raises job_ready only after it has seen job_valid
    still receives every accepted job, so the job output register fills
    without waiting for ready."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED + 9, sizes=(16, 8, 32), scheduler_delay=(1, 20))
    scheduler.ready_waits_for_valid = True
    source = Source(rng)
    await firmware.setup()

    posted = 0
    while posted < 60:
        ring = HP if rng.random() < 0.6 else NP
        count = rng.randint(1, 4)
        make = source.dci if ring == HP else source.pbch
        await firmware.post(ring, [make() for _ in range(count)])
        posted += count
        await cycles(dut, rng.randint(0, 10))

    await firmware.wait_records(posted)
    check_records(firmware, scheduler)
    assert len(scheduler.jobs) == posted
    watchdog.check()


@cocotb.test()
async def test_completion_ring_full(dut):
    """With the completion ring full the writer waits and reports CQ_FULL,
    fetch stops at the reorder buffer's depth, nothing is lost, and a new
    CQ_CI lets the writer go on."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 2, sizes=(32, 8, 4))
    source = Source(rng)
    firmware.consuming = False
    await firmware.setup()
    await firmware.post(HP, [source.dci() for _ in range(24)])
    await firmware.post(NP, [source.pbch() for _ in range(6)])
    await cycles(dut, 1500)

    status = await apb.read(addr("STATUS"))
    assert status & STATUS_CQ_FULL, f"STATUS {status:#x} without CQ_FULL"
    assert await apb.read(addr("CQ_PI")) == 3, "writer went past a full ring"
    written = len(writer.log)
    hp_ci = await firmware.ci(HP)
    np_ci = await firmware.ci(NP)
    rings = [parse_record(memory.read(CQ_BASE + 32 * slot, 32))["ring"] for slot in range(3)]
    assert hp_ci == min(24, 16 + rings.count(HP)), "HP fetch not held by its reorder buffer"
    assert np_ci == min(6, 4 + rings.count(NP)), "NP fetch not held by its reorder buffer"
    await cycles(dut, 300)
    assert len(writer.log) == written, "record written into a full ring"
    assert await firmware.ci(HP) == hp_ci and await firmware.ci(NP) == np_ci

    firmware.consuming = True
    await firmware.wait_records(30)
    await cycles(dut, 50)
    check_records(firmware, scheduler)
    records, error = check_record_writes(writer, CQ_BASE, 4)
    assert (records, error) == (30, None)
    await cycles(dut, 20)
    assert not await apb.read(addr("STATUS")) & STATUS_CQ_FULL
    watchdog.check()


@cocotb.test()
async def test_abort_with_jobs_in_flight(dut):
    """An abort of the high-priority ring while reads, checks and jobs are
    in flight: results that arrived before it are kept, every other
    accepted job completes as ABORTED, late results are dropped, unfetched
    descriptors get no record, the normal ring goes on, and the ring can be
    set up and used again after the drain."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 200000, SEED + 3, sizes=(32, 8, 64))
    source = Source(rng)
    await firmware.setup()
    await apb.write(addr("IRQ_ENABLE"), IRQ_HP_DRAINED)
    scheduler.hold = True
    await firmware.post(HP, [source.dci() for _ in range(14)])
    await firmware.post(NP, [source.pbch() for _ in range(5)])
    while len([job for job in scheduler.jobs if job["RING"] == HP]) < 12:
        await cycles(dut, 4)

    # Some results land before the abort
    scheduler.release(4)
    while len(scheduler.returned) < 4:
        await cycles(dut, 2)
    kept = {(job["RING"], job["INDEX"]) for _, job, _ in scheduler.returned}
    await cycles(dut, 5)

    # Hold descriptor reads in flight, among them a descriptor that fails its
    # checks and one whose read fails, and post more that will never be read
    reader.paused[HP] = True
    second = len(firmware.posted[HP])
    reader.inject(firmware.base[HP] + 64 * ((firmware.pi[HP] + 1) % firmware.size[HP]),
                  AXI_DECERR)
    await firmware.post(HP, [source.dci(term=3)] + [source.dci() for _ in range(9)])
    await cycles(dut, 40)
    await apb.write(addr("CTRL"), CTRL_NP_EN | CTRL_HP_ABORT)
    assert await apb.read(addr("STATUS")) & STATUS_HP_ABORTING
    await cycles(dut, 20)
    reader.paused[HP] = False
    scheduler.hold = False

    while not await apb.read(addr("STATUS")) & STATUS_HP_DRAINED:
        await cycles(dut, 10)
    status = await apb.read(addr("STATUS"))
    assert not status & (STATUS_HP_ABORTING | STATUS_HP_BUSY), f"STATUS {status:#x}"
    assert await apb.read(addr("IRQ_STATUS")) & IRQ_HP_DRAINED
    assert read(dut.irq) == 1
    fetched_hp = len(reader.requests[0])
    assert fetched_hp < 24, "every descriptor was read, so none was left unfetched"
    await firmware.wait_records(fetched_hp + 5)
    await cycles(dut, 100)
    hp_records = [r for r in firmware.records if r["ring"] == HP]
    assert len(hp_records) == fetched_hp, f"{len(hp_records)} HP records, {fetched_hp} read"

    # Jobs without a result are aborted; the rejected descriptor and the read
    # error keep their own status
    aborted = set()
    errors = {(HP, second + 1): ERR_DESC_DECERR}
    for seq in range(fetched_hp):
        desc, index, visible = firmware.posted[HP][seq]
        job = expected_check(desc, HP, visible) is None and (HP, seq) not in errors
        if job and ((HP, index) not in kept or seq >= second):
            aborted.add((HP, seq))
    statuses = check_records(firmware, scheduler, aborted=aborted, descriptor_errors=errors)
    assert statuses.get(ABORTED, 0) == len(aborted) and len(aborted) >= fetched_hp - 6
    assert statuses.get(0x19) == 1 and statuses.get(ERR_DESC_DECERR) == 1
    reader.errors.clear()
    late = [item for item in scheduler.returned if item[1]["RING"] == HP]
    assert len(late) == len([job for job in scheduler.jobs if job["RING"] == HP])

    # Set the drained ring up again and use it
    await apb.write(addr("IRQ_STATUS"), 0xFF)
    await firmware.setup_ring(HP)
    assert await firmware.ci(HP) == 0
    # STATUS read in the cycle after the enable write
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    status, _, _ = await apb.transfer(addr("STATUS"), False, setup_now=True)
    assert not status & STATUS_HP_DRAINED, f"STATUS {status:#x} right after enabling"
    firmware.posted[HP] = firmware.posted[HP][:fetched_hp]
    await firmware.post(HP, [source.dci() for _ in range(6)])
    await firmware.wait_records(fetched_hp + 5 + 6)
    await cycles(dut, 50)
    check_records(firmware, scheduler, aborted=aborted, descriptor_errors=errors)
    records, error = check_record_writes(writer, CQ_BASE, 64)
    assert (records, error) == (fetched_hp + 11, None)
    watchdog.check()


@cocotb.test()
async def test_abort_meets_result(dut):
    """A result that arrives in the same cycle as the abort request is kept;
    the other job of the ring completes as ABORTED."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 50000, SEED + 4)
    source = Source(rng)
    await firmware.setup()
    scheduler.hold = True
    await firmware.post(NP, [source.pbch(), source.pbch()])
    while len(scheduler.jobs) < 2:
        await cycles(dut, 2)
    await cycles(dut, 4)
    scheduler.manual = True
    await cycles(dut, 2)
    first = scheduler.pending[0][1]
    result = job_result(first)
    result.update(RING=NP, ROB=first["ROB"])

    # Abort write and result in the access phase of the same cycle
    async with apb.lock:
        await after_edge(dut)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = addr("CTRL")
        dut.s_apb_pwdata.value = CTRL_HP_EN | CTRL_NP_ABORT
        dut.s_apb_pstrb.value = 0xF
        await after_edge(dut)
        dut.s_apb_penable.value = 1
        dut.res_valid.value = 1
        dut.res_data.value = pack(result, RESULT_FIELDS)
        await FallingEdge(dut.clk)
        assert read(dut.res_ready) == 1 and read(dut.s_apb_pready) == 1
        await after_edge(dut)
        dut.res_valid.value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
    scheduler.pending.pop(0)
    scheduler.manual = False
    scheduler.hold = False

    await firmware.wait_records(2)
    await cycles(dut, 20)
    check_records(firmware, scheduler, aborted={(NP, 1)})
    assert await apb.read(addr("STATUS")) & STATUS_NP_DRAINED
    assert await apb.read(addr("IRQ_STATUS")) & IRQ_NP_DRAINED
    watchdog.check()


class OfferMonitor:
    """Watches the admission's job offer to the command processor's job
    register: once offered, a job stays offered with the same payload until
    it is taken."""

    def __init__(self, dut):
        self.admit = dut.u_cmd.u_admit
        self.dut = dut
        self.offers = []
        self.held_aborting = 0
        self.errors = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        admit = self.admit
        waiting = None
        while True:
            await FallingEdge(self.dut.clk)
            if not read(self.dut.rst_n):
                waiting = None
                continue
            valid = read(admit.send_valid)
            data = read(admit.send_data) if valid else None
            if waiting is not None:
                if not valid:
                    self.errors.append(f"offer withdrawn, abort_hp {read(self.dut.abort_hp)}")
                elif data != waiting:
                    self.errors.append("offer payload changed before it was taken")
            if valid and waiting is None:
                self.offers.append(unpack(data, JOB_FIELDS))
            if valid and read(self.dut.abort_hp):
                self.held_aborting += 1
            waiting = data if valid and not read(admit.send_ready) else None


@cocotb.test()
async def test_abort_with_offer_waiting(dut):
    """An abort of the high-priority ring while an admitted job is offered
    and the scheduler takes nothing: the offer stays up with its payload
    until taken, every accepted job completes as ABORTED, and the ring
    drains."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 10)
    source = Source(rng)
    monitor = OfferMonitor(dut)
    scheduler.ready_rate = 0.0
    await firmware.setup()
    await firmware.post(HP, [source.dci(link=0, term=1) for _ in range(5)])

    # The job register holds one job and the admission offers the next
    admit = dut.u_cmd.u_admit
    steady = 0
    while steady < 8:
        await cycles(dut, 1)
        steady = steady + 1 if read(dut.job_valid) and read(admit.send_valid) else 0
    offered = monitor.offers[-1]

    await apb.write(addr("CTRL"), CTRL_NP_EN | CTRL_HP_ABORT)
    assert await apb.read(addr("STATUS")) & STATUS_HP_ABORTING
    await cycles(dut, 30)
    assert read(admit.send_valid) == 1, "offer withdrawn by the abort"
    assert monitor.held_aborting >= 30, f"offer held {monitor.held_aborting} cycles in the abort"
    scheduler.ready_rate = 0.7

    while not await apb.read(addr("STATUS")) & STATUS_HP_DRAINED:
        await cycles(dut, 10)
    fetched = len(reader.requests[0])
    await firmware.wait_records(fetched)
    await cycles(dut, 50)
    assert not monitor.errors, monitor.errors[:4]
    sent = [(job["ROB"], job["IN_ADDR"]) for job in scheduler.jobs]
    assert (offered["ROB"], offered["IN_ADDR"]) in sent, "held offer never reached the scheduler"
    aborted = {(HP, seq) for seq in range(fetched)
               if expected_check(firmware.posted[HP][seq][0], HP,
                                 firmware.posted[HP][seq][2]) is None}
    assert len(aborted) >= 3
    statuses = check_records(firmware, scheduler, aborted=aborted, fetched={HP: fetched, NP: 0})
    assert statuses.get(ABORTED, 0) == len(aborted)
    watchdog.check()


@cocotb.test()
async def test_descriptor_read_errors(dut):
    """SLVERR and DECERR on descriptor reads give records with the read
    status and tag 0, and each ring goes on with its next descriptor."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 5)
    source = Source(rng)
    await firmware.setup()
    errors = {}
    total = 0
    for _ in range(12):
        for ring in (HP, NP):
            descriptors = [source.dci() if ring == HP else source.uci() for _ in range(3)]
            start = len(firmware.posted[ring])
            for offset in range(3):
                if rng.random() < 0.4:
                    index = (firmware.pi[ring] + offset) % firmware.size[ring]
                    code = rng.choice((AXI_SLVERR, AXI_DECERR))
                    reader.inject(firmware.base[ring] + 64 * index, code)
                    errors[(ring, start + offset)] = (
                        ERR_DESC_SLVERR if code == AXI_SLVERR else ERR_DESC_DECERR)
            await firmware.post(ring, descriptors)
            total += 3
        for ring in (HP, NP):
            await firmware.drained_fetch(ring)
        reader.errors.clear()
    await firmware.wait_records(total)
    statuses = check_records(firmware, scheduler, descriptor_errors=errors)
    assert statuses.get(ERR_DESC_SLVERR, 0) + statuses.get(ERR_DESC_DECERR, 0) == len(errors)
    assert statuses.get(ERR_DESC_SLVERR, 0) and statuses.get(ERR_DESC_DECERR, 0)
    watchdog.check()


@cocotb.parametrize(phase_write=[False, True])
@cocotb.test()
async def test_record_write_error(dut, phase_write):
    """An error response to a record write sets FATAL and HALTED, raises
    the interrupt and stops every further write and fetch."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 6 + int(phase_write))
    source = Source(rng)
    writer.inject(2 * 5 + int(phase_write), AXI_SLVERR)
    await firmware.setup()
    await apb.write(addr("IRQ_ENABLE"), IRQ_FATAL)
    await firmware.post(HP, [source.dci() for _ in range(12)])
    await firmware.post(NP, [source.uci() for _ in range(6)])
    while not await apb.read(addr("STATUS")) & STATUS_FATAL:
        await cycles(dut, 10)
    status = await apb.read(addr("STATUS"))
    assert status & STATUS_HALTED
    assert await apb.read(addr("IRQ_STATUS")) & IRQ_FATAL
    await cycles(dut, 2)
    assert read(dut.irq) == 1

    requests = len(reader.requests[0]) + len(reader.requests[1])
    written = len(writer.log)
    await cycles(dut, 500)
    assert len(writer.log) == written, "record written after the fatal error"
    assert len(reader.requests[0]) + len(reader.requests[1]) == requests, "fetch after the halt"
    records, error = check_record_writes(writer, CQ_BASE, firmware.size["CQ"])
    assert error == ("phase error" if phase_write else "body error")
    assert records == 5 + int(phase_write)
    assert await apb.read(addr("CQ_PI")) == 5
    assert len(firmware.records) == 5
    check_records(firmware, scheduler)
    await apb.write(addr("IRQ_STATUS"), 0xFF)
    assert await apb.read(addr("STATUS")) & STATUS_FATAL, "FATAL cleared without reset"
    watchdog.check()


@cocotb.test()
async def test_setup_with_reads_in_flight(dut):
    """A disabled ring is set up again while its descriptor reads are in
    flight: the reads complete and are accepted, CI restarts at 0 and stays
    there for them, and the new ring is then fetched from index 0."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 60000, SEED + 10)
    source = Source(rng)
    await firmware.setup()
    reader.paused[HP] = True
    await firmware.post(HP, [source.dci() for _ in range(6)])
    while len(reader.requests[0]) < 4:
        await cycles(dut, 2)
    await apb.write(addr("CTRL"), CTRL_NP_EN)
    in_flight = len(reader.requests[0])
    assert await firmware.ci(HP) == 0
    await apb.write(addr("HP_SIZE"), firmware.size[HP])
    firmware.pi[HP] = 0
    assert await apb.read(addr("HP_PI")) == 0
    reader.paused[HP] = False
    while len([r for r in firmware.records if r["ring"] == HP]) < in_flight:
        await cycles(dut, 4)
    assert await firmware.ci(HP) == 0, "reads from before the set-up moved CI"
    assert len(reader.requests[0]) == in_flight

    # The old descriptors that were never read get no record
    firmware.posted[HP] = firmware.posted[HP][:in_flight]
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    await firmware.post(HP, [source.dci() for _ in range(5)])
    await firmware.wait_records(in_flight + 5)
    await cycles(dut, 50)
    check_records(firmware, scheduler)
    assert await firmware.ci(HP) == 5
    requests = reader.requests[0][in_flight:]
    assert [address for address, _, _ in requests] == [HP_BASE + 64 * index for index in range(5)]
    watchdog.check()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic returns the block to its reset state; an APB
    access in the first cycle after it completes, and traffic then starts
    again from sequence number 0."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 8)
    source = Source(rng)
    await firmware.setup()
    await firmware.post(HP, [source.dci() for _ in range(10)])
    await firmware.post(NP, [source.uci() for _ in range(4)])
    await cycles(dut, 60)
    assert len(writer.log) or scheduler.jobs, "no traffic at the reset"

    firmware.task.cancel()
    async with apb.lock:
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await after_edge(dut)
            await FallingEdge(dut.clk)
            assert read(dut.irq) == 0
            assert read(dut.s_apb_pready) == 0
            # Client valids are registers, low from the first reset edge on
            for name in ("desc_rd_req_valid", "rec_wr_req_valid", "rec_wr_dat_valid",
                         "job_valid", "abort_hp", "abort_np"):
                assert read(getattr(dut, name)) == 0, f"{name} high in reset"
        dut.rst_n.value = 1
    value, error, waits = await apb.transfer(addr("STATUS"), False, setup_now=True)
    assert (value, error, waits) == (0, 0, 0), f"first access after reset: {value, error, waits}"
    for name in ("CTRL", "HP_CI", "NP_CI", "CQ_PI", "HP_SIZE", "IRQ_STATUS"):
        assert await apb.read(addr(name)) == 0, f"{name} not reset"

    # New rings in fresh memory
    memory.data.clear()
    firmware = Firmware(dut, apb, memory, (16, 8, 32),
                        bases=(HP_BASE + 0x10000, NP_BASE + 0x10000, CQ_BASE + 0x10000))
    scheduler.jobs.clear()
    writer.log.clear()
    await firmware.setup()
    await firmware.post(HP, [source.dci() for _ in range(8)])
    await firmware.post(NP, [source.pbch() for _ in range(4)])
    await firmware.wait_records(12)
    await cycles(dut, 50)
    check_records(firmware, scheduler)
    records, error = check_record_writes(writer, CQ_BASE + 0x10000, 32)
    assert (records, error) == (12, None)
    watchdog.check()


@cocotb.test()
async def test_cq_setup_moves_records(dut):
    """A completion ring set up again while the block is idle takes every
    later record at its new base from slot 0 with phase 1, also the first
    records after the enable that follows the set-up at once."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED + 9)
    source = Source(rng)
    await firmware.setup()
    await firmware.post(HP, [source.dci() for _ in range(5)])
    await firmware.post(NP, [source.pbch() for _ in range(2)])
    await firmware.wait_records(7)
    await cycles(dut, 50)
    assert check_record_writes(writer, CQ_BASE, firmware.size["CQ"]) == (7, None)

    # Rings off and idle, descriptors waiting, then a new completion ring
    # and the enable right after it
    await apb.write(addr("CTRL"), 0)
    while await apb.read(addr("STATUS")) & (STATUS_HP_BUSY | STATUS_NP_BUSY):
        await cycles(dut, 4)
    firmware.consuming = False
    await firmware.post(HP, [source.dci() for _ in range(6)])
    await firmware.post(NP, [source.uci(), source.pbch()])
    writer.log.clear()
    moved = CQ_BASE + 0x2_0000_0400
    firmware.base["CQ"] = moved
    firmware.size["CQ"] = 16
    firmware.cq_ci = 0
    firmware.phase = 1
    memory.write(moved, bytes(32 * 16))
    # The low base word goes last, so the last set-up pulse is the one that
    # brings the new low address bits
    base_lo, base_hi, size, _, _ = RING_REGS["CQ"]
    await apb.write(addr(size), 16)
    await apb.write(addr(base_hi), moved >> 32)
    await apb.write(addr(base_lo), moved & 0xFFFFFFFF)
    assert await apb.read(addr("CQ_PI")) == 0
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    firmware.consuming = True
    await firmware.wait_records(15)
    await cycles(dut, 50)
    assert check_record_writes(writer, moved, 16) == (8, None)
    assert await apb.read(addr("CQ_PI")) == 8
    old = [parse_record(memory.read(CQ_BASE + 32 * slot, 32)) for slot in range(7, 9)]
    assert all(record["phase"] == 0 for record in old), "a record went to the old ring"
    check_records(firmware, scheduler)
    watchdog.check()
