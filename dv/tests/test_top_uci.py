# ---------------------------------------------------------------------------
# test_top_uci.py : UCI encodes at the top level
# ---------------------------------------------------------------------------
import cocotb
from cocotbext.axi.constants import AxiResp

from tb.env import TopTest, run
from tmg_model import uci
from tmg_model.layout import RING_HP, RING_NP, ST_OK, TYPE_UCI

SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)
BEAT_BYTES = 16


# ===========================================================================
# Output buffer checker
# ===========================================================================
class UciOutputs:
    """Takes the write beats and responses of UCI output buffers from the
    scoreboard's stream, and checks each buffer when its record arrives."""

    def __init__(self, env):
        self.env = env
        self.monitor = env.monitor
        self.scoreboard = env.scoreboard
        self.windows = {}
        self.bytes = {}
        self.bursts = {}
        self.checked = 0
        self._route(self.monitor.beat_listeners, self.scoreboard._on_beat, self._on_beat)
        self._route(self.monitor.burst_listeners, self.scoreboard._on_burst, self._on_burst)
        self.scoreboard.record_listeners.append(self._on_record)

    @staticmethod
    def _route(listeners, original, mine):
        index = listeners.index(original)

        def router(burst, *rest):
            if not mine(burst, *rest):
                original(burst, *rest)

        listeners[index] = router

    def expect(self, job):
        desc = job.desc
        start = desc.out_addr
        stop = start + -(-uci.plan(desc.K, desc.E, desc.log2n).out_bytes // BEAT_BYTES) * 16
        self.windows[id(job)] = (start, stop, job)
        self.bytes[id(job)] = {}
        self.bursts[id(job)] = []

    def _window(self, address):
        for key, (start, stop, job) in self.windows.items():
            if start <= address < stop:
                return key, start, stop, job
        return None

    def _on_beat(self, burst, address, data, strobes, cycle):
        found = self._window(burst.address)
        if found is None:
            return False
        key, start, stop, job = found
        if not start <= address < stop:
            raise AssertionError(f"cycle {cycle}: UCI write beat at {address:#x} leaves "
                                 f"the output buffer of {job.label}")
        if burst not in self.bursts[key]:
            self.bursts[key].append(burst)
        out_bytes = -(-job.desc.E // 8)
        for byte in range(BEAT_BYTES):
            if (strobes >> byte) & 1:
                offset = address + byte - start
                if offset >= out_bytes:
                    raise AssertionError(f"cycle {cycle}: {job.label} strobes byte {offset} "
                                         f"of a {out_bytes}-byte output")
                self.bytes[key][offset] = data[byte]
        return True

    def _on_burst(self, burst):
        return self._window(burst.address) is not None

    def _on_record(self, entry, record):
        job = entry.job
        if job is None or job.desc.type != TYPE_UCI or id(job) not in self.windows:
            return
        key = id(job)
        # the record's body bursts are still in the scoreboard's slot state here
        state = self.scoreboard.slots.get(self.scoreboard.completed)
        body = min(burst.aw_cycle for burst in state.bursts) if state and state.bursts \
            else self.monitor.cycle
        for burst in self.bursts[key]:
            if not 0 <= burst.b_cycle < body:
                raise AssertionError(f"record of {job.label} issued at cycle {body}, before "
                                     f"the response of its write at {burst.address:#x} "
                                     f"(cycle {burst.b_cycle})")
        if record.status == ST_OK:
            desc = job.desc
            image = uci.encode(desc.K, desc.E, desc.log2n, job.payload).image
            seen = self.bytes[key]
            missing = [offset for offset in range(len(image)) if offset not in seen]
            if missing:
                raise AssertionError(f"{job.label}: output bytes {missing[:8]} not written")
            for offset, value in enumerate(image):
                if seen[offset] != value:
                    raise AssertionError(f"{job.label}: output byte {offset} is "
                                         f"{seen[offset]:02x}, model {value:02x}")
            self.checked += 1
        del self.windows[key]


# ===========================================================================
# Base
# ===========================================================================
class UciTest(TopTest):

    max_cycles = 400_000
    backpressure = 0.3
    read_latency = (2, 20)
    write_latency = (0, 8)

    async def start_uci(self, np_size=8, cq_size=16):
        self.fw.model.units.add("uci")
        self.outputs = UciOutputs(self.env)
        await self.fw.setup(hp_size=16, np_size=np_size, cq_size=cq_size)

    def uci_job(self, A, E, log2n, **notes):
        job = self.jobs.uci(A, E, log2n)
        job.notes.update(notes)
        return job

    async def submit_uci(self, ring, jobs):
        """Stages jobs, registering each UCI output buffer before it is published."""
        fw = self.fw
        for job in jobs:
            await fw.wait_space(ring, 1)
            fw.stage(ring, job)
            if job.desc.type == TYPE_UCI:
                self._place_errors(job)
                self.outputs.expect(job)
        await fw.publish(ring)

    def _place_errors(self, job):
        """Error beats in the payload (reads) or the output buffer (writes)."""
        desc = job.desc
        plan = uci.plan(desc.K, desc.E, desc.log2n)
        for key, address, length, write in (
                ("read_error", desc.in_addr, plan.in_bytes, False),
                ("write_error", desc.out_addr, plan.out_bytes, True)):
            if key not in job.notes:
                continue
            response, beat = job.notes[key]
            first = address - address % BEAT_BYTES
            beats = -(-(address + length) // BEAT_BYTES) - address // BEAT_BYTES
            start = first + BEAT_BYTES * (beat if beat >= 0 else beats + beat)
            self.env.memory.errors.add(start, BEAT_BYTES, response, reads=not write,
                                       writes=write)
            self.fw.model.memory.add_error(start, BEAT_BYTES, response)

    def finish_check(self):
        if self.outputs.windows:
            labels = [job.label for _, _, job in self.outputs.windows.values()]
            raise AssertionError(f"UCI outputs never completed: {labels}")
        self.logger.info(f"UCI output buffers checked against the model: {self.outputs.checked}")


# ===========================================================================
# UCI and PBCH on the normal ring
# ===========================================================================
class UciWithPbch(UciTest):
    """UCI encodes of one and two code blocks between PBCH decodes, and DCI
    candidates on the high-priority ring, with random AXI delays."""

    async def scenario(self):
        await self.start_uci()
        cases = [(12, 44, 6), (19, 400, 10), (20, 60, 6), (64, 120, 10), (360, 1088, 10),
                 (1013, 3001, 10), (1706, 8192, 10), (100, 300, 9), (37, 31 + 37, 7)]
        for step, (A, E, log2n) in enumerate(cases):
            await self.submit_uci(RING_NP, [self.uci_job(A, E, log2n), self.jobs.pbch()])
            if step % 3 == 0:
                await self.fw.submit(RING_HP, [self.jobs.dci(64, 216), self.jobs.dci(48, 108)])
        await self.env.finish()
        self.finish_check()


# ===========================================================================
# Read and write errors
# ===========================================================================
class UciErrors(UciTest):
    """SLVERR and DECERR on UCI payload reads and output writes; each ends its
    own job, and the ring goes on."""

    async def scenario(self):
        await self.start_uci()
        jobs = []
        for target, response, beat in (("read", SLVERR, 0), ("read", DECERR, -1),
                                       ("write", SLVERR, 0), ("write", DECERR, -1),
                                       ("write", SLVERR, 3)):
            job = self.uci_job(500, 2000, 10)
            job.label = f"UCI {target} error {response}"
            job.notes[f"{target}_error"] = (response, beat)
            jobs += [job, self.uci_job(200, 600, 9), self.jobs.pbch()]
        await self.submit_uci(RING_NP, jobs)
        await self.env.finish()
        self.finish_check()


# ===========================================================================
# Unaligned payloads and buffers
# ===========================================================================
class UciUnaligned(UciTest):
    """Payloads at random byte offsets and across 4 KB, outputs ending mid-beat,
    and a misaligned output buffer that the field check rejects."""

    backpressure = 0.2

    async def scenario(self):
        await self.start_uci(np_size=16, cq_size=24)
        jobs = []
        for index in range(16):
            A = 12 + 97 * index
            E = max(A + 40, 129 + 61 * index)
            log2n = min(10, max(5, (A + 24).bit_length()))
            if not uci.plan(A, E, log2n).valid:
                log2n = 10
            job = self.uci_job(A, E, log2n)
            jobs.append(job)
        misaligned = self.jobs.uci(40, 200, 8, out_aligned=False)
        jobs.insert(5, misaligned)
        await self.submit_uci(RING_NP, jobs)
        await self.env.finish()
        self.finish_check()


@cocotb.test()
async def uci_with_pbch(dut):
    await run(UciWithPbch)


@cocotb.test()
async def uci_errors(dut):
    await run(UciErrors)


@cocotb.test()
async def uci_unaligned(dut):
    await run(UciUnaligned)
