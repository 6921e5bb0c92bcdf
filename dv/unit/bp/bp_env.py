# ---------------------------------------------------------------------------
# bp_env.py : tmg_bp bench drivers and model checks
# ---------------------------------------------------------------------------
"""Drives tmg_bp from Python models of code construction and the LLR store,
and checks every result and every iteration trace beat against the
bit-exact BP model."""

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from unit_harness import reset, start_clock, to_int
from tmg_model import bp, chains, channel, codecon, ratercv
from tmg_model.construct import select_n

STORE_RD_LATENCY = 3
ROW_LLRS = 16
CH_W = 6
RNTI_W = 16
TBL_FROZEN = 0
TBL_INFO = 1
TBL_CONST = 2
TBL_LANES = 4
TBL_ENTRY_W = 33
ST_OK = 0x00
ST_NOT_FOUND = 0x01
ST_ERR_ECC = 0x30
ST_ABORTED = 0x40
JOB_DCI = codecon.JOB_DCI
JOB_PBCH = codecon.JOB_PBCH

# A reduced build of the engine decodes codes up to 2^BP_LOG2N_MAX only, so
# its run draws random jobs in that range.
LOG2N_MAX = int(os.environ.get("BP_LOG2N_MAX", "9"))


def iteration_bound(log2n):
    """Cycle budget of one iteration: 2n (ceil(N/256) + 3)."""
    N = 1 << log2n
    return 2 * log2n * (-(-N // 256) + 3)


def pack(bits):
    word = 0
    for i, bit in enumerate(bits):
        word |= int(bit) << i
    return word


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------
@dataclass
class BpJob:
    job_type: int
    log2n: int
    K: int
    E: int
    rntis: list
    llr6: np.ndarray
    settings: bp.BpSettings
    slot: int = 0
    rnti_cnt: int = None
    tables: object = None
    expected: object = None
    name: str = ""
    result: dict = field(default_factory=dict)
    beats: list = field(default_factory=list)
    first_attempt: int = 0
    accept_cycle: int = None
    first_valid_cycle: int = None

    @property
    def N(self):
        return 1 << self.log2n

    def prepare(self):
        self.tables = codecon.build_tables(self.job_type, self.log2n, self.K, self.E)
        rntis = self.rntis if self.job_type == JOB_DCI else ()
        self.expected = bp.bp_decode(self.llr6, self.tables, rntis, settings=self.settings,
                                     start_attempt=self.first_attempt)
        if self.rnti_cnt is None:
            self.rnti_cnt = len(self.rntis) if self.job_type == JOB_DCI else 0
        return self

    def again(self, settings=None, name=None, first_attempt=0):
        """The same LLRs and code as a new job, optionally with other settings
        or a first attempt other than 0."""
        job = BpJob(self.job_type, self.log2n, self.K, self.E, list(self.rntis), self.llr6,
                    settings or self.settings, slot=self.slot, rnti_cnt=self.rnti_cnt,
                    name=name or self.name, first_attempt=first_attempt)
        return job.prepare()


def random_settings(rng, **fixed):
    values = {
        "term": int(rng.integers(0, 3)),
        "iter_cap": int(rng.integers(1, 41)),
        "scale": int(rng.integers(8, 17)),
        "shift": int(rng.integers(0, 3)),
        "stable": int(rng.integers(0, 5)),
        "osc": int(rng.integers(0, 4)),
        "noprog": int(rng.integers(0, 8)),
    }
    values.update(fixed)
    return bp.BpSettings(**values)


def dci_job(rng, K, E, settings, snr_db=None, rnti_count=None, rnti_slot=None,
            wrong_rnti=False, slot=None, name=""):
    A = K - 24
    payload = rng.integers(0, 2, A, dtype=np.uint8)
    count = rnti_count or int(rng.integers(1, 5))
    rntis = [int(v) for v in rng.choice(0x10000, size=count, replace=False)]
    index = int(rng.integers(0, count)) if rnti_slot is None else rnti_slot
    rnti = rntis[index] if not wrong_rnti else (rntis[index] ^ 0x5A5A)
    bits = chains.dci_encode(payload[None, :], rnti, E)[0]
    log2n = select_n(K, E, 9).bit_length() - 1
    if snr_db is None:
        llr = np.where(bits == 0, 100, -100)
    else:
        llr = channel.llr_bytes(bits, snr_db, rng).astype(np.int64)
    llr6, _ = ratercv.recover(llr, K, 1 << log2n)
    slot = int(rng.integers(0, 8)) if slot is None else slot
    job = BpJob(JOB_DCI, log2n, K, E, rntis, llr6, settings, slot=slot,
                name=f"{name} K={K} E={E}")
    job.sent_payload = payload
    return job.prepare()


def random_dci_job(rng, settings, snr_db=None, K=None, E=None, name=""):
    fixed_K, fixed_E = K, E
    while True:
        K = int(rng.integers(36, 165)) if fixed_K is None else fixed_K
        E = int(rng.integers(K + 8, 3 * K + 200)) if fixed_E is None else fixed_E
        if select_n(K, E, 9) <= 1 << LOG2N_MAX:
            break
        assert fixed_K is None or fixed_E is None, f"K={K} E={E} is above N = {1 << LOG2N_MAX}"
    return dci_job(rng, K=K, E=E, settings=settings, snr_db=snr_db, name=name)


def pbch_job(rng, settings, snr_db=None, rnti_cnt=0, name=""):
    payload = rng.integers(0, 2, chains.PBCH_PAYLOAD, dtype=np.uint8)
    bits = chains.pbch_encode(payload[None, :])[0]
    K = chains.PBCH_PAYLOAD + 24
    if snr_db is None:
        llr = np.where(bits == 0, 100, -100)
    else:
        llr = channel.llr_bytes(bits, snr_db, rng).astype(np.int64)
    llr6, _ = ratercv.recover(llr, K, 512)
    # PBCH ignores the RNTI fields, so they may hold anything
    rntis = [int(v) for v in rng.integers(0, 0x10000, 4)]
    job = BpJob(JOB_PBCH, 9, K, chains.PBCH_E, rntis, llr6, settings,
                slot=int(rng.integers(0, 8)), rnti_cnt=rnti_cnt, name=name)
    job.sent_payload = payload
    return job.prepare()


def slot_job(rng, job_type, log2n, K, E, llr6, settings, rntis=(), name=""):
    """A job from given slot contents."""
    job = BpJob(job_type, log2n, K, E, list(rntis), np.asarray(llr6, dtype=np.int64), settings,
                slot=int(rng.integers(0, 8)), name=name)
    return job.prepare()


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------
# A job of four attempts of 63 iterations at N = 512 with their loads ends
# well inside this many cycles after acceptance; a result that has not come by
# then fails the test at once instead of holding it until its test's watchdog.
JOB_CYCLE_LIMIT = 4 * 8000


class BpBench:
    """Table writer, LLR store with loader 1, job, result and trace ports."""

    def __init__(self, dut, rng, store_stall=0.2, result_stall=0.2):
        self.dut = dut
        self.rng = rng
        self.store_stall = store_stall
        self.result_stall = result_stall
        self.cycle = 0
        self.slots = {}
        self.uncorrectable = set()
        self.bad_reads = {}
        self.read_counts = {}
        self.corrected = set()
        self.responses = deque()
        self.current = None
        self.result_cycle = None
        self.internal_errors = 0
        self.wdog_pulses = 0
        self.orphan_beats = 0

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for signal in (dut.tbl_valid, dut.tbl_sel, dut.tbl_addr, dut.tbl_data,
                       dut.next_discard_pulse, dut.job_valid, dut.job_slot, dut.job_k,
                       dut.job_type, dut.job_rnti_cnt, dut.job_rnti, dut.job_term,
                       dut.job_iter_cap, dut.job_scale, dut.cfg_shift, dut.cfg_stable,
                       dut.cfg_osc, dut.cfg_noprog, dut.ld_req_ready, dut.ld_rsp_valid,
                       dut.ld_rsp_data, dut.ld_rsp_corrected, dut.ld_rsp_uncorrectable,
                       dut.res_ready, dut.abort_pulse, dut.job_e, dut.job_list,
                       dut.job_attempt, dut.cfg_amp, dut.cfg_seed, dut.cfg_gate_flips,
                       dut.cfg_gate_conv, dut.cfg_gate_osc):
            signal.value = 0
        dut.job_log2n.value = 5
        dut.cfg_wdog.value = 0xFFFFF
        await reset(dut)
        cocotb.start_soon(self._store())
        cocotb.start_soon(self._monitor())

    # store ----------------------------------------------------------------
    def fill_slot(self, slot, llr6):
        rows = []
        values = np.asarray(llr6, dtype=np.int64)
        for row in range(0, values.size, ROW_LLRS):
            word = 0
            for b, value in enumerate(values[row:row + ROW_LLRS]):
                word |= (int(value) & 0x3F) << (CH_W * b)
            rows.append(word)
        self.slots[slot] = rows

    async def _store(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            # The store is reset with the engine and drops its pipeline
            if dut.rst_n.value == 0:
                self.responses.clear()
                dut.ld_req_ready.value = 0
                dut.ld_rsp_valid.value = 0
                dut.ld_rsp_uncorrectable.value = 0
                dut.ld_rsp_corrected.value = 0
                self.cycle += 1
                continue
            dut.ld_req_ready.value = int(self.rng.random() >= self.store_stall)
            due = self.responses[0] if self.responses else None
            if due is not None and due[0] == self.cycle:
                self.responses.popleft()
                _, slot, row = due
                data = self.slots[slot][row]
                reads = self.read_counts.get((slot, row), 0)
                self.read_counts[(slot, row)] = reads + 1
                bad = ((slot, row) in self.uncorrectable or
                       reads in self.bad_reads.get((slot, row), ()))
                if bad:
                    # An uncorrectable row arrives with wrong data
                    data ^= int(self.rng.integers(1, 1 << 62))
                dut.ld_rsp_valid.value = 1
                dut.ld_rsp_data.value = data
                dut.ld_rsp_uncorrectable.value = int(bad)
                dut.ld_rsp_corrected.value = int((slot, row) in self.corrected)
            else:
                dut.ld_rsp_valid.value = 0
                dut.ld_rsp_uncorrectable.value = 0
                dut.ld_rsp_corrected.value = 0
            await ReadOnly()
            if dut.ld_req_valid.value == 1 and dut.ld_req_ready.value == 1:
                slot = to_int(dut.ld_req_slot)
                row = to_int(dut.ld_req_row)
                self.responses.append((self.cycle + STORE_RD_LATENCY, slot, row))
            self.cycle += 1

    def fail_reads(self, slot, row, reads):
        """Makes the given reads of a row uncorrectable (0 is the next read)."""
        self.read_counts[(slot, row)] = 0
        self.bad_reads[(slot, row)] = set(reads)

    # tables ----------------------------------------------------------------
    def pack_lanes(self, entries):
        """Four entries to a write. Lanes past the table's end carry random
        bits, which the engine must ignore."""
        words = []
        for group in range(-(-len(entries) // TBL_LANES)):
            data = 0
            for lane in range(TBL_LANES):
                index = TBL_LANES * group + lane
                if index < len(entries):
                    value = entries[index]
                else:
                    value = int(self.rng.integers(0, 1 << TBL_ENTRY_W))
                data |= value << (TBL_ENTRY_W * lane)
            words.append(data)
        return words

    async def write_tables(self, tables, at_once=False):
        """Writes one table group a cycle, after next_free, or from the current
        falling edge on when at_once is set."""
        dut = self.dut
        while not at_once:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.next_free.value == 1:
                break
        words = [(TBL_FROZEN, g, v) for g, v in enumerate(self.pack_lanes(tables.frozen_rows()))]
        words += [(TBL_INFO, g, v) for g, v in enumerate(self.pack_lanes(tables.info_words()))]
        words += [(TBL_CONST, 0, tables.constant)]
        self.rng.shuffle(words)
        for number, (sel, address, data) in enumerate(words):
            if number or not at_once:
                await FallingEdge(dut.clk)
            dut.tbl_valid.value = 1
            dut.tbl_sel.value = sel
            dut.tbl_addr.value = address
            dut.tbl_data.value = data
        await FallingEdge(dut.clk)
        dut.tbl_valid.value = 0

    # jobs -------------------------------------------------------------------
    def _drive_settings(self, settings, wdog):
        dut = self.dut
        dut.job_term.value = settings.term
        dut.job_iter_cap.value = settings.iter_cap
        dut.job_scale.value = settings.scale
        dut.cfg_shift.value = settings.shift
        dut.cfg_stable.value = settings.stable
        dut.cfg_osc.value = settings.osc
        dut.cfg_noprog.value = settings.noprog
        dut.cfg_wdog.value = wdog
        dut.job_list.value = settings.bp_list
        dut.cfg_amp.value = settings.amp
        dut.cfg_seed.value = settings.seed
        dut.cfg_gate_flips.value = settings.gate_flips
        dut.cfg_gate_conv.value = settings.gate_conv
        dut.cfg_gate_osc.value = settings.gate_osc

    def _scramble_settings(self):
        """Register values change after acceptance; the job must not see them."""
        dut = self.dut
        dut.cfg_shift.value = int(self.rng.integers(0, 3))
        dut.cfg_stable.value = int(self.rng.integers(0, 64))
        dut.cfg_osc.value = int(self.rng.integers(0, 64))
        dut.cfg_noprog.value = int(self.rng.integers(0, 64))
        dut.cfg_wdog.value = int(self.rng.integers(0, 1 << 20))
        dut.cfg_amp.value = int(self.rng.integers(0, 32))
        dut.cfg_seed.value = int(self.rng.integers(0, 1 << 16))
        dut.cfg_gate_flips.value = int(self.rng.integers(0, 1 << 10))
        dut.cfg_gate_conv.value = int(self.rng.integers(0, 2))
        dut.cfg_gate_osc.value = int(self.rng.integers(0, 2))

    async def offer(self, job, wdog=0xFFFFF):
        dut = self.dut
        self.fill_slot(job.slot, job.llr6)
        await FallingEdge(dut.clk)
        dut.job_valid.value = 1
        dut.job_slot.value = job.slot
        dut.job_log2n.value = job.log2n
        dut.job_k.value = job.K
        dut.job_e.value = job.E
        dut.job_attempt.value = job.first_attempt
        dut.job_type.value = job.job_type
        dut.job_rnti_cnt.value = job.rnti_cnt
        word = 0
        for index, rnti in enumerate(job.rntis):
            word |= rnti << (RNTI_W * index)
        dut.job_rnti.value = word
        self._drive_settings(job.settings, wdog)
        while True:
            await ReadOnly()
            if dut.job_ready.value == 1:
                break
            await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        job.accept_cycle = self.cycle
        self.current = job
        await FallingEdge(dut.clk)
        dut.job_valid.value = 0
        self._scramble_settings()

    async def result(self, job):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.res_ready.value = int(self.rng.random() >= self.result_stall)
            await ReadOnly()
            if dut.res_valid.value == 1 and job.first_valid_cycle is None:
                job.first_valid_cycle = self.cycle
            if dut.res_valid.value == 1 and dut.res_ready.value == 1:
                break
            if job.accept_cycle is not None and \
                    self.cycle - job.accept_cycle > JOB_CYCLE_LIMIT:
                raise AssertionError(f"{job.name}: no result {JOB_CYCLE_LIMIT} cycles "
                                     f"after acceptance")
        job.result = {
            "status": to_int(dut.res_status),
            "found": to_int(dut.res_found),
            "rnti_idx": to_int(dut.res_rnti_idx),
            "iters": to_int(dut.res_iters),
            "class": to_int(dut.res_class),
            "payload": to_int(dut.res_payload),
            "extra": to_int(dut.res_extra),
        }
        self.result_cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.res_ready.value = 0
        self.current = None
        return job.result

    async def run(self, job, tables_written=False, wdog=0xFFFFF):
        if not tables_written:
            await self.write_tables(job.tables)
        await self.offer(job, wdog=wdog)
        return await self.result(job)

    async def reset_now(self, cycles=3):
        """Resets the engine from a falling edge, with every driven valid low,
        and returns at the falling edge where the reset ends."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.tbl_valid.value = 0
        dut.job_valid.value = 0
        dut.res_ready.value = 0
        dut.abort_pulse.value = 0
        dut.next_discard_pulse.value = 0
        self.current = None
        quiet = True
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            quiet = quiet and all(
                signal.value == 0 for signal in (dut.job_ready, dut.next_free, dut.res_valid,
                                                 dut.ld_req_valid, dut.busy, dut.trace_valid,
                                                 dut.wdog_pulse, dut.internal_err_pulse))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        return quiet

    async def pulse_abort(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.abort_pulse.value = 1
        await FallingEdge(dut.clk)
        dut.abort_pulse.value = 0

    # observation -------------------------------------------------------------
    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst_n.value == 0:
                continue
            if dut.internal_err_pulse.value == 1:
                self.internal_errors += 1
            if dut.wdog_pulse.value == 1:
                self.wdog_pulses += 1
            if dut.trace_valid.value != 1:
                continue
            if self.current is None:
                self.orphan_beats += 1
                continue
            mask = (1 << self.current.N) - 1
            self.current.beats.append({
                "t": to_int(dut.trace_iter),
                "u": to_int(dut.trace_u) & mask,
                "x": to_int(dut.trace_x) & mask,
                "flips": to_int(dut.trace_flips),
                "g_pass": to_int(dut.trace_g_pass),
                "crc_pass": to_int(dut.trace_crc_pass),
                "attempt": to_int(dut.trace_attempt),
                "cycle": self.cycle,
            })


# ---------------------------------------------------------------------------
# Checks against the model
# ---------------------------------------------------------------------------
def crc_lanes(job):
    """trace_crc_pass bits that the specification defines for this job."""
    return (1 << job.rnti_cnt) - 1 if job.job_type == JOB_DCI else 1


def expected_beat(job, it):
    return {"attempt": it.attempt, "t": it.t, "u": pack(it.u), "x": pack(it.x),
            "flips": it.flips, "g_pass": int(it.g_pass), "crc_pass": it.crc_pass}


def check_beats(job, count=None):
    """The first count beats (all when None) against the model's trace."""
    errors = []
    trace = job.expected.trace
    count = len(trace) if count is None else count
    if len(job.beats) != count:
        errors.append(f"{len(job.beats)} trace beats seen, {count} expected")
    lanes = crc_lanes(job)
    for beat, it in zip(job.beats, trace[:count]):
        want = expected_beat(job, it)
        seen = dict(beat)
        seen["crc_pass"] &= lanes
        for key, value in want.items():
            if seen[key] != value:
                errors.append(f"attempt {it.attempt} iteration {it.t} {key}: expected {value:#x}, "
                              f"seen {seen[key]:#x}")
                return errors
    return errors


def check_job(job, log):
    """Compares the result and every trace beat with the model."""
    expected = job.expected
    seen = job.result
    wanted = {"status": expected.status, "found": int(expected.found),
              "rnti_idx": expected.rnti_idx, "iters": expected.iters,
              "class": expected.cls, "payload": pack(expected.payload),
              "extra": expected.extra}
    errors = [f"{key}: expected {value:#x}, seen {seen.get(key, -1):#x}"
              for key, value in wanted.items() if seen.get(key) != value]
    errors += check_beats(job)
    if errors:
        log.error("%s: %s", job.name, "; ".join(errors[:4]))
    return errors


def check_cut_short(job, log, status, cls=None, extra=None):
    """A job ended early (abort, watchdog, store error): its beats are a
    prefix of the model's trace, the beats of its last attempt are as many as
    res_iters says, it stops no later than the model, and nothing is found."""
    seen = job.result
    expected = job.expected
    errors = []
    if seen["status"] != status:
        errors.append(f"status: expected {status:#x}, seen {seen['status']:#x}")
    if cls is not None and seen["class"] != cls:
        errors.append(f"class: expected {cls}, seen {seen['class']}")
    if extra is not None and seen["extra"] != extra:
        errors.append(f"extra attempts: expected {extra}, seen {seen['extra']}")
    if seen["found"] or seen["payload"] or seen["rnti_idx"]:
        errors.append(f"found, payload or RNTI index set on a cut job: {seen}")
    if seen["extra"] > expected.extra:
        errors.append(f"attempt {seen['extra']}, the model ends at {expected.extra}")
    elif seen["extra"] == expected.extra and seen["iters"] > expected.iters:
        errors.append(f"{seen['iters']} iterations, the model ends at {expected.iters}")
    last = sum(1 for beat in job.beats if beat["attempt"] == seen["extra"])
    if last != seen["iters"]:
        errors.append(f"{last} beats in attempt {seen['extra']}, res_iters {seen['iters']}")
    errors += check_beats(job, min(len(job.beats), len(expected.trace)))
    if errors:
        log.error("%s: %s", job.name, "; ".join(errors[:4]))
    return errors


def coverage(jobs):
    """Outcome counts of a set of jobs, from the model."""
    counts = {bp.CLASS_NAMES[c]: 0 for c in range(5)}
    for job in jobs:
        counts[bp.CLASS_NAMES[job.expected.cls]] += 1
    return counts
