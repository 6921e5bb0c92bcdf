# ---------------------------------------------------------------------------
# scl_env.py : tmg_scl bench drivers and model checks
# ---------------------------------------------------------------------------
"""Drives tmg_scl from Python models of code construction and the LLR store,
and checks every result and every list update against the bit-exact model."""

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from unit_harness import reset, start_clock, to_int
from tmg_model import chains, codecon, crc, ratercv, scl_fixed
from tmg_model.codecon import SCRAMBLED_FROM
from tmg_model.construct import encode, select_n
from tmg_model.ratematch import rate_match

STORE_RD_LATENCY = 3
ROW_LLRS = 16
CH_W = 6
PM_W = 10
RNTIS = 4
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

# Sizes of the engine under test. A reduced build (TMG_LIST_MAX and
# TMG_LOG2N_MAX_DEC) names its own in SCL_LIST_MAX and SCL_LOG2N_MAX, and the
# job generators then draw only jobs that it can decode.
LIST_MAX = int(os.environ.get("SCL_LIST_MAX", "8"))
LOG2N_MAX = int(os.environ.get("SCL_LOG2N_MAX", "9"))
PATHS = LIST_MAX
PATH_W = max(1, PATHS.bit_length() - 1)
LIST_SIZES = [size for size in (1, 2, 4, 8) if size <= LIST_MAX]
PBCH_FITS = LOG2N_MAX >= 9


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------
@dataclass
class Job:
    job_type: int
    log2n: int
    K: int
    E: int
    list_size: int
    rntis: list
    llr6: np.ndarray
    slot: int = 0
    tables: object = None
    expected: object = None
    uncorrectable_row: int = None
    abort_after: int = None
    name: str = ""
    result: dict = field(default_factory=dict)
    events: list = field(default_factory=list)
    check_cycles: list = field(default_factory=list)
    result_cycle: int = None

    @property
    def A(self):
        return self.K - 24

    def prepare(self):
        self.tables = codecon.build_tables(self.job_type, self.log2n, self.K, self.E)
        rntis = self.rntis if self.job_type == JOB_DCI else []
        self.expected = scl_fixed.decode_scl(self.llr6, self.tables, self.list_size, rntis)
        return self


def quantize(values):
    return np.clip(np.rint(values), -128, 127).astype(np.int64)


def channel_bytes(rng, bits, snr_db=None, amplitude=24.0, scale=4.0):
    """BPSK LLR bytes of transmitted bits, noise-free or with AWGN (Es/N0 in dB),
    each byte the channel LLR 2r/sigma^2 times a fixed scale."""
    symbols = 1.0 - 2.0 * bits.astype(np.float64)
    if snr_db is None:
        return quantize(amplitude * symbols)
    sigma = np.sqrt(0.5 / (10.0 ** (snr_db / 10.0)))
    received = symbols + sigma * rng.standard_normal(bits.shape)
    return quantize(scale * 2.0 * received / sigma ** 2)


def dci_job(rng, K, E, list_size, snr_db=None, rnti_count=None, rnti_slot=None,
            wrong_rnti=False, slot=0, name=""):
    A = K - 24
    payload = rng.integers(0, 2, A, dtype=np.uint8)
    count = rnti_count or int(rng.integers(1, 5))
    rntis = [int(v) for v in rng.choice(0x10000, size=count, replace=False)]
    index = int(rng.integers(0, count)) if rnti_slot is None else rnti_slot
    rnti = rntis[index] if not wrong_rnti else (rntis[index] ^ 0x5A5A)
    bits = chains.dci_encode(payload[None, :], rnti, E)[0]
    log2n = select_n(K, E, 9).bit_length() - 1
    llr6, _ = ratercv.recover(channel_bytes(rng, bits, snr_db), K, 1 << log2n)
    job = Job(JOB_DCI, log2n, K, E, list_size, rntis, llr6, slot=slot, name=name)
    job.sent_payload = payload
    job.sent_index = index
    return job.prepare()


def code_fits(K, E):
    return select_n(K, E, 9) <= (1 << LOG2N_MAX)


def random_dci_job(rng, list_size, snr_db=None, K=None, E=None, name=""):
    """A DCI job with K and E drawn where not given. Drawn sizes are drawn
    again until the code fits the engine, which the full size always does."""
    drawn_k = K is None
    drawn_e = E is None
    for _ in range(10000):
        K = int(rng.integers(36, 165)) if drawn_k else K
        E = int(rng.integers(K + 8, 3 * K + 200)) if drawn_e else E
        if code_fits(K, E) or not (drawn_k or drawn_e):
            break
    return dci_job(rng, K=K, E=E, list_size=list_size, snr_db=snr_db,
                   slot=int(rng.integers(0, 8)), name=f"{name} K={K} E={E}")


def pbch_job(rng, list_size, snr_db=None, slot=0, name=""):
    payload = rng.integers(0, 2, chains.PBCH_PAYLOAD, dtype=np.uint8)
    bits = chains.pbch_encode(payload[None, :])[0]
    K = chains.PBCH_PAYLOAD + 24
    log2n = 9
    llr6, _ = ratercv.recover(channel_bytes(rng, bits, snr_db), K, 1 << log2n)
    job = Job(JOB_PBCH, log2n, K, chains.PBCH_E, list_size, [], llr6, slot=slot, name=name)
    job.sent_payload = payload
    job.sent_index = 0
    return job.prepare()


def noise_job(rng, K, E, list_size, rnti_count=4, slot=0, name=""):
    """A DCI candidate that carries no codeword: every LLR byte is drawn
    uniformly from -128 to 127."""
    log2n = select_n(K, E, 9).bit_length() - 1
    llr6, _ = ratercv.recover(rng.integers(-128, 128, E), K, 1 << log2n)
    rntis = [int(v) for v in rng.choice(0x10000, size=rnti_count, replace=False)]
    job = Job(JOB_DCI, log2n, K, E, list_size, rntis, llr6, slot=slot, name=name)
    job.sent_payload = None
    job.sent_index = None
    return job.prepare()


def find_jobs(make, accept, count, first_seed, attempts=400):
    """The first count jobs made by make(rng) from seeds first_seed onwards
    for which accept(job) holds."""
    found = []
    for seed in range(first_seed, first_seed + attempts):
        job = make(np.random.default_rng(seed))
        if accept(job):
            job.name = f"{job.name} seed {seed}"
            found.append(job)
            if len(found) == count:
                return found
    raise AssertionError(f"{len(found)} of {count} jobs found in {attempts} seeds")


def scrambled_leaves(tables):
    """Leaves, by start position, that hold an RNTI-scrambled parity bit."""
    positions = [int(tables.info_positions[j]) for j in np.flatnonzero(tables.is_crc)
                 if tables.index[j] >= SCRAMBLED_FROM]
    return sorted({leaf.start for leaf in scl_fixed.plan_leaves(tables.frozen)
                   for position in positions
                   if leaf.start <= position < leaf.start + leaf.size})


def kill_leaves(job):
    """Leaves, by start position, at which the model kills a live path."""
    return sorted({event.leaf.start for event in job.expected.trace if event.kind == "kill"})


def decodes_sent(job):
    expected = job.expected
    return (job.sent_payload is not None and expected.found
            and np.array_equal(expected.payload, job.sent_payload)
            and (job.job_type != JOB_DCI or expected.rnti_index == job.sent_index))


def first_parity_leaf(tables):
    entry = int(np.flatnonzero(tables.is_crc)[0])
    position = tables.info_positions[entry]
    for leaf in scl_fixed.plan_leaves(tables.frozen):
        if leaf.start <= position < leaf.start + leaf.size:
            return leaf, entry
    raise AssertionError("no leaf holds the first parity bit")


def kill_job(list_size, attempts=400):
    """A noise-free DCI whose first parity bit in decoding order is sent
    inverted, chosen so that the model kills every path at that bit."""
    for seed in range(attempts):
        rng = np.random.default_rng(seed)
        K = int(rng.integers(36, 165))
        E = int(rng.integers(K + 4, 2 * K + 64))
        A = K - 24
        if not code_fits(K, E):
            continue
        log2n = select_n(K, E, 9).bit_length() - 1
        tables = codecon.build_tables(JOB_DCI, log2n, K, E)
        leaf, entry = first_parity_leaf(tables)
        payload = rng.integers(0, 2, A, dtype=np.uint8)
        rnti = int(rng.integers(0, 0x10000))
        block = crc.dci_attach(payload, rnti)
        block[A + int(tables.index[entry])] ^= 1
        codeword = encode(chains.dci_code(A, E), block, interleave=True)
        bits = rate_match(codeword, K, E)
        llr6, _ = ratercv.recover(np.where(bits == 1, -100, 100), K, tables.N)
        job = Job(JOB_DCI, log2n, K, E, list_size, [rnti], llr6, name=f"kill seed {seed}")
        job.tables = tables
        job.expected = scl_fixed.decode_scl(llr6, tables, list_size, [rnti])
        kills = [event for event in job.expected.trace if event.kind == "kill"]
        if (kills and kills[0].leaf == leaf and kills[0].alive_paths == 0
                and job.expected.early_stop):
            return job
    raise AssertionError("no case found that kills every path at the first parity bit")


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------
class SclBench:
    """Table writer, LLR store with its loader port, job and result ports."""

    def __init__(self, dut, rng, store_stall=0.2, result_stall=0.2):
        self.dut = dut
        self.rng = rng
        self.store_stall = store_stall
        self.result_stall = result_stall
        self.cycle = 0
        self.slots = {}
        self.uncorrectable = set()
        self.corrected = set()
        self.responses = deque()
        self.current = None
        self.last_row_cycle = None
        self.accept_cycle = None
        self.result_cycle = None
        self.errors = []
        self.before_living = 0
        self.before_alive = [0] * PATHS
        self.internal_errors = 0

    async def start(self):
        dut = self.dut
        start_clock(dut)
        dut.tbl_valid.value = 0
        dut.tbl_sel.value = 0
        dut.tbl_addr.value = 0
        dut.tbl_data.value = 0
        dut.job_valid.value = 0
        dut.job_slot.value = 0
        dut.job_list_log2.value = 0
        dut.job_log2n.value = 5
        dut.job_k.value = 0
        dut.job_type.value = 0
        dut.job_rnti_cnt.value = 0
        dut.job_rnti.value = 0
        dut.ld_req_ready.value = 0
        dut.ld_rsp_valid.value = 0
        dut.ld_rsp_data.value = 0
        dut.ld_rsp_corrected.value = 0
        dut.ld_rsp_uncorrectable.value = 0
        dut.res_ready.value = 0
        dut.abort_pulse.value = 0
        dut.next_discard_pulse.value = 0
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
                dut.ld_rsp_valid.value = 1
                dut.ld_rsp_data.value = self.slots[slot][row]
                dut.ld_rsp_uncorrectable.value = int((slot, row) in self.uncorrectable)
                dut.ld_rsp_corrected.value = int((slot, row) in self.corrected)
                self.last_row_cycle = self.cycle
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
    async def offer(self, job):
        dut = self.dut
        self.fill_slot(job.slot, job.llr6)
        await FallingEdge(dut.clk)
        dut.job_valid.value = 1
        dut.job_slot.value = job.slot
        dut.job_list_log2.value = job.list_size.bit_length() - 1
        dut.job_log2n.value = job.log2n
        dut.job_k.value = job.K
        dut.job_type.value = job.job_type
        dut.job_rnti_cnt.value = len(job.rntis) if job.job_type == JOB_DCI else 0
        word = 0
        for index, rnti in enumerate(job.rntis):
            word |= rnti << (16 * index)
        dut.job_rnti.value = word
        while True:
            await ReadOnly()
            if dut.job_ready.value == 1:
                break
            await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        self.accept_cycle = self.cycle
        self.current = job
        self.before_living = 1
        self.before_alive = [((1 << len(job.rntis)) - 1) if job.job_type == JOB_DCI else 1] * PATHS
        await FallingEdge(dut.clk)
        dut.job_valid.value = 0

    async def result(self, job):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.res_ready.value = int(self.rng.random() >= self.result_stall)
            await ReadOnly()
            if dut.res_valid.value == 1 and dut.res_ready.value == 1:
                break
        job.result = {
            "status": to_int(dut.res_status),
            "found": to_int(dut.res_found),
            "rnti_index": to_int(dut.res_rnti_idx),
            "metric": to_int(dut.res_metric),
            "payload": to_int(dut.res_payload),
        }
        self.result_cycle = self.cycle
        job.result_cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.res_ready.value = 0
        return job.result

    async def run(self, job, tables_written=False):
        if not tables_written:
            await self.write_tables(job.tables)
        await self.offer(job)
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
                                                 dut.ld_req_valid, dut.busy))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        return quiet

    # observation -------------------------------------------------------------
    async def _monitor(self):
        """Samples the list after every sort and every CRC check.

        A sort is seen in the cycle of u_list.sort_event, when the survivors
        and their dead marks are in the slot registers. A check is seen in the
        cycle after u_track.kill_valid, when the new marks and cleared alive
        bits are in.
        """
        dut = self.dut
        check_next = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.internal_err_pulse.value == 1:
                self.internal_errors += 1
            check = check_next
            check_next = dut.u_track.kill_valid.value == 1
            if self.current is None:
                continue
            sort = dut.u_list.sort_event.value == 1
            if not (sort or check):
                continue
            valid = to_int(dut.u_list.slot_valid)
            dead = to_int(dut.u_list.slot_dead)
            living = valid & ~dead
            metric = to_int(dut.u_list.slot_metric)
            origin = to_int(dut.u_list.slot_origin)
            alive_word = to_int(dut.u_track.alive)
            alive = [(alive_word >> (RNTIS * s)) & 0xF for s in range(PATHS)]
            metrics = [(metric >> (PM_W * s)) & 0x3FF for s in range(PATHS)]
            if sort:
                index = to_int(dut.u_list.sort_index)
                paths = []
                for slot in range(PATHS):
                    if not (valid >> slot) & 1:
                        continue
                    candidate = (index >> (4 * slot)) & 0xF
                    source = (origin >> (PATH_W * slot)) & ((1 << PATH_W) - 1)
                    paths.append((slot, candidate >> 1, candidate, metrics[slot], alive[source]))
                self.current.events.append(("sort", tuple(paths), dead))
                self.before_living = living
                self.before_alive = [alive[(origin >> (PATH_W * s)) & ((1 << PATH_W) - 1)]
                                     for s in range(PATHS)]
            else:
                killed = tuple(s for s in range(PATHS)
                               if (self.before_living >> s) & 1 and not (living >> s) & 1)
                paths = tuple((s, s, -1, metrics[s], alive[s]) for s in range(PATHS)
                              if (valid >> s) & 1)
                kind = None
                if killed:
                    kind = "kill"
                elif any((valid >> s) & 1 and alive[s] != self.before_alive[s]
                         for s in range(PATHS)):
                    kind = "mask"
                if kind is not None:
                    self.current.events.append((kind, paths, dead))
                self.current.check_cycles.append(self.cycle)
                self.before_living = living
                self.before_alive = alive


# ---------------------------------------------------------------------------
# Checks against the model
# ---------------------------------------------------------------------------
def model_events(job):
    """The model's trace as (kind, paths, dead slots), dead slots as a mask."""
    out = []
    for event in job.expected.trace:
        paths = tuple((p.slot, p.parent, p.candidate, p.metric, p.alive) for p in event.paths)
        dead = sum(1 << p.slot for p in event.paths if p.dead)
        out.append((event.kind, paths, dead))
    return out


def dead_at_end(job):
    """Dead paths in the list after the model's last event."""
    trace = job.expected.trace
    return sum(1 for p in trace[-1].paths if p.dead) if trace else 0


def ends_dead(job):
    """The model's list holds no alive path after its last event."""
    trace = job.expected.trace
    return bool(trace) and trace[-1].alive_paths == 0


def coverage(jobs):
    """Outcome and list-event counts of a set of jobs, from the model."""
    counts = {"jobs": len(jobs), "found": 0, "not_found": 0, "early_stop": 0, "sort": 0,
              "kill": 0, "mask": 0, "found_with_dead": 0, "ended_by_sort": 0}
    for job in jobs:
        counts["found" if job.expected.found else "not_found"] += 1
        counts["early_stop"] += int(job.expected.early_stop)
        for event in job.expected.trace:
            counts[event.kind] += 1
        counts["found_with_dead"] += int(job.expected.found and dead_at_end(job) > 0)
        counts["ended_by_sort"] += int(ends_dead(job) and job.expected.trace[-1].kind == "sort")
    return counts


def check_job(job, log):
    """Compares the result and every list update with the model."""
    expected = job.expected
    errors = []
    exp_status = ST_OK if expected.found else ST_NOT_FOUND
    exp_payload = 0
    for i, bit in enumerate(expected.payload):
        exp_payload |= int(bit) << i
    seen = job.result
    wanted = {"status": exp_status, "found": int(expected.found),
              "rnti_index": expected.rnti_index, "metric": expected.metric,
              "payload": exp_payload}
    for key, value in wanted.items():
        if seen.get(key) != value:
            errors.append(f"{key}: expected {value:#x}, seen {seen.get(key):#x}")
    events = model_events(job)
    if len(events) != len(job.events):
        errors.append(f"{len(events)} list events expected, {len(job.events)} seen")
    for number, (want, got) in enumerate(zip(events, job.events)):
        if want != got:
            errors.append(f"event {number}: expected {want}, seen {got}")
            break
    if errors:
        log.error("%s: %s", job.name, "; ".join(errors[:4]))
    return errors
