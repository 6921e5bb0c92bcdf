# ---------------------------------------------------------------------------
# test_top_uci_stop.py : UCI jobs stopped during their output writes
# ---------------------------------------------------------------------------
import collections
import os

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

from tb import error_regs
from tb.defs import D
from tb.firmware import ABORT_BIT, ABORTING_BIT, DRAINED_BIT, ENABLE_BIT, OFF_CI, RING_REG
from tb.env import run
from test_top_uci import UciTest
from test_top_watchdog import entry_of, watchdog_failed
from tmg_model import uci
from tmg_model.layout import DESC_BYTES, ENGINE_NONE, RING_HP, RING_NP

SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)
BEAT_BYTES = 16
PAGE_BYTES = 4096
APB_INPUTS = ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
              "s_apb_pstrb", "s_apb_pprot")

# long job: 63 output beats in eight bursts
LONG_SHAPE = (1000, 8000, 10)
# four 8-beat bursts and a shorter one
ERROR_A = 300
ERROR_LOG2N = 10
ERROR_EXTRA_BITS = (128, 256, 384, 512)
SHORT_SHAPE = (100, 600, 9)
# response latencies tried with both error responses
DENSE_LATENCY = (16, 28)

READ_LATENCY = 4
WRITE_LATENCY = 4
WDOG_UCI_RESET = 0x10000
# cycles from the abort's access phase to STATUS.NP_DRAINED
DRAIN_LIMIT = 2000
RECORD_LIMIT = 20_000

OUTPUT_BASE = 0x50_0000_0000
PAYLOAD_BASE = 0x60_0000_0000


def sweep_from_env(name, default):
    """Inclusive range "first:last" from the run file, or the default."""
    text = os.environ.get(name)
    if not text:
        return default
    first, last = (int(part) for part in text.split(":"))
    return range(first, last + 1)


# ===========================================================================
# Write side with a fixed response latency
# ===========================================================================
class FixedLatencyWrites:
    """Takes over the memory's write side: AWREADY and WREADY stay high, and
    each burst is answered `latency` cycles after its last beat, whatever
    the bursts before it. A burst listed in `fail` answers its response and
    writes no data."""

    def __init__(self, env, latency):
        self.env = env
        self.memory = env.memory
        self.port = env.memory.write_if
        self.latency = latency
        self.fail = {}
        self.responses = collections.deque()
        self.queued = Event()
        for name in ("aw", "w", "b"):
            self.memory.pauses[name].release()
            self.memory.pauses[name].rate = 0.0
        self.port.aw_channel.queue_occupancy_limit = -1
        self.port.w_channel.queue_occupancy_limit = -1

        # the write side restarts this process after a reset
        self.port._process_write = self._process
        if self.port._process_write_cr is not None:
            self.port._process_write_cr.cancel()
        self.port._process_write_cr = cocotb.start_soon(self._process())
        self.sender = cocotb.start_soon(self._send())

    def fail_burst(self, address, response):
        self.fail[address] = response

    async def _process(self):
        port = self.port
        while True:
            aw = await port.aw_channel.recv()
            address = int(aw.awaddr) - int(aw.awaddr) % BEAT_BYTES
            beats = int(aw.awlen) + 1
            response = self.fail.pop(address, int(AxiResp.OKAY))
            for _ in range(beats):
                w = await port.w_channel.recv()
                if not response:
                    data = int(w.wdata).to_bytes(BEAT_BYTES, "little")
                    strobes = int(w.wstrb)
                    for lane in range(BEAT_BYTES):
                        if strobes >> lane & 1:
                            self.memory.mem.write(address + lane, data[lane:lane + 1])
                address += BEAT_BYTES
            self.responses.append((self.memory.cycle + self.latency, int(aw.awid), response))
            self.queued.set()

    async def _send(self):
        clock_edge = RisingEdge(self.memory.clock)
        while True:
            while not self.responses:
                self.queued.clear()
                await self.queued.wait()
            due, ident, response = self.responses[0]
            while self.memory.cycle < due:
                await clock_edge
            self.responses.popleft()
            b = self.port.b_channel._transaction_obj()
            b.bid = ident
            b.bresp = response
            self.port.b_channel.send_nowait(b)


# ===========================================================================
# Port events of one job
# ===========================================================================
class JobTraffic:
    """Payload reads and output write bursts of one UCI job, from the port
    monitor. Every output burst must carry its beats after its address."""

    def __init__(self, env, job, descriptor):
        self.env = env
        self.job = job
        desc = job.desc
        work = uci.plan(desc.K, desc.E, desc.log2n)
        self.payload = (desc.in_addr, desc.in_addr + work.in_bytes)
        self.output = (desc.out_addr, desc.out_addr + work.out_bytes)
        self.descriptor = descriptor
        self.fetched = []
        self.reads = []
        self.bursts = []
        monitor = env.monitor
        monitor.ar_listeners.append(self._on_read)
        monitor.aw_listeners.append(self._on_address)
        monitor.beat_listeners.append(self._on_beat)
        monitor.read_done_listeners.append(self._on_fetch)

    def close(self):
        monitor = self.env.monitor
        monitor.ar_listeners.remove(self._on_read)
        monitor.aw_listeners.remove(self._on_address)
        monitor.beat_listeners.remove(self._on_beat)
        monitor.read_done_listeners.remove(self._on_fetch)

    def _on_fetch(self, burst, cycle):
        if burst.address == self.descriptor:
            self.fetched.append(cycle)

    def reference(self, event):
        """Cycle of `event`: ("burst", n) is the AW handshake of output
        burst n, ("fetched",) the last beat of the descriptor read."""
        if event[0] == "burst":
            return self.bursts[event[1]].aw_cycle if len(self.bursts) > event[1] else None
        return self.fetched[0] if self.fetched else None

    def _on_read(self, address, beats, cycle):
        first, stop = self.payload
        if address < stop and first < address + BEAT_BYTES * beats:
            self.reads.append(cycle)

    def _on_address(self, burst):
        first, stop = self.output
        if first <= burst.address < stop:
            self.bursts.append(burst)

    def _on_beat(self, burst, address, data, strobes, cycle):
        if burst in self.bursts and cycle < burst.aw_cycle:
            raise AssertionError(f"cycle {cycle}: beat of the burst at {burst.address:#x} "
                                 f"before its address (cycle {burst.aw_cycle})")

    def open_bursts(self):
        """Bursts offered whose beats or response have not all come."""
        return [burst for burst in self.bursts
                if len(burst.data) != burst.beats or burst.b_cycle < 0]

    def describe(self):
        return ", ".join(f"{burst.address - self.output[0]:#x}: AW {burst.aw_cycle}, "
                         f"{len(burst.data)}/{burst.beats} beats, B {burst.b_cycle}"
                         for burst in self.bursts)


# ===========================================================================
# Base
# ===========================================================================
class UciStopTest(UciTest):
    """One job at a time on a bus that never stalls: reads after a fixed
    latency, and writes answered after a fixed latency from their last beat.
    Buffers start on their own 4 KB pages, so every job of a shape has the
    same bursts."""

    max_cycles = 1_500_000
    backpressure = 0.0
    read_latency = (READ_LATENCY, READ_LATENCY)
    write_latency = (WRITE_LATENCY, WRITE_LATENCY)

    async def start_stop_test(self, latency=WRITE_LATENCY):
        error_regs.install(self.fw)
        await self.start_uci(np_size=4, cq_size=16)
        self.writes = FixedLatencyWrites(self.env, latency)
        self.pages = 0
        self.scoreboard = self.env.scoreboard

    def place(self, job):
        """Payload and output at the start of pages of their own."""
        self.pages += 1
        job.llr_offset = PAYLOAD_BASE + PAGE_BYTES * self.pages
        job.desc.in_addr = job.llr_offset
        job.desc.out_addr = OUTPUT_BASE + 2 * PAGE_BYTES * self.pages
        job.notes["out_aligned"] = None
        return job

    def long_job(self, label):
        return self.place(self.uci_job(*LONG_SHAPE, label=label))

    def short_job(self, label="short UCI"):
        return self.place(self.uci_job(*SHORT_SHAPE, label=label))

    def traffic(self, job):
        """Port events of the job that will be staged next on the normal ring."""
        state = self.fw.rings[RING_NP]
        return JobTraffic(self.env, job, state.base + DESC_BYTES * state.pi)

    async def run_job(self, job):
        """Publishes one job, waits for its record, and checks that every
        output burst offered got its beats and response before it."""
        traffic = self.traffic(job)
        await self.submit_uci(RING_NP, [job])
        await self.fw.wait_records(RECORD_LIMIT)
        traffic.close()
        self.check_closed(traffic, "at its record")
        return traffic

    def check_closed(self, traffic, when):
        left = traffic.open_bursts()
        if left:
            raise AssertionError(f"{traffic.job.label}: output bursts not finished {when}: "
                                 f"{traffic.describe()}")

    async def calibrate(self):
        """Port timing of the long job with nothing stopping it."""
        traffic = await self.run_job(self.long_job("long UCI, calibration"))
        addresses = [burst.aw_cycle for burst in traffic.bursts]
        if len(addresses) < 4 or not traffic.reads:
            raise AssertionError(f"calibration job: {len(addresses)} output bursts, payload "
                                 f"reads {traffic.reads}")
        period = addresses[2] - addresses[1]
        second = addresses[1] - traffic.reads[0]
        last = max(burst.b_cycle for burst in traffic.bursts) - traffic.reads[0]
        self.logger.info(f"long job: {len(addresses)} output bursts of "
                         f"{[burst.beats for burst in traffic.bursts]} beats, second address "
                         f"{second} cycles after the payload read, burst period {period}, "
                         f"last response after {last}")
        return second, period, last


# ===========================================================================
# Abort sweep
# ===========================================================================
class UciAbortSweep(UciStopTest):
    """CTRL.NP_ABORT with its setup phase d cycles after the AW handshake of
    the long job's second output burst, for each d of the sweep, and d
    cycles after the last beat of its descriptor read, around its payload
    read. Every output burst offered gets all its beats and response, the
    job completes ABORTED (or OK with the model's image), NP_DRAINED
    follows within the drain limit, and a short job after the ring is set
    up again is the model's. The latest payload read and output write
    address of the aborted job after the abort is reported."""

    async def scenario(self):
        await self.start_stop_test()
        await self.calibrate()
        cases = [(("burst", 1), delay)
                 for delay in sweep_from_env("TB_ABORT_SWEEP", range(0, 100))]
        cases += [(("fetched",), delay)
                  for delay in sweep_from_env("TB_ABORT_FETCH_SWEEP", range(0, 25))]

        latest = {"AR": None, "AW": None}
        drains = []
        for event, delay in cases:
            where = f"d = {delay} after {' '.join(str(part) for part in event)}"
            self.logger.info(f"abort at {where}")
            await self.run_job(self.short_job(f"short UCI before the abort at {where}"))
            traffic, edge, drained = await self.abort_long_job(event, delay, where)
            drains.append(drained - edge)
            seen = {"AR": traffic.reads,
                    "AW": [burst.aw_cycle for burst in traffic.bursts]}
            for name, cycles in seen.items():
                if cycles and (latest[name] is None or max(cycles) - edge > latest[name][0]):
                    latest[name] = (max(cycles) - edge, where)
            await self.set_up_again(RING_NP)

        await self.run_job(self.short_job("short UCI after the sweep"))
        await self.run_job(self.long_job("long UCI after the sweep"))
        await self.env.finish()
        self.finish_check()
        shown = {name: "none" if value is None else f"{value[0]} cycles ({value[1]})"
                 for name, value in latest.items()}
        self.logger.info(f"UCI stop bound: over {len(cases)} aborts, the last payload AR came "
                         f"{shown['AR']} and the last output AW {shown['AW']} after the edge "
                         "that ends the abort's access phase")
        self.logger.info(f"drain after the abort: {min(drains)} to {max(drains)} cycles")

    async def abort_long_job(self, event, delay, where):
        """One long job aborted at `delay` cycles after `event`; returns its
        traffic, the abort's edge and the cycle at which it drained."""
        fw = self.fw
        job = self.long_job(f"long UCI, abort at {where}")
        traffic = self.traffic(job)
        await self.submit_uci(RING_NP, [job])
        fw.allow_abort(RING_NP)
        edge = await self.abort_at(traffic, event, delay)
        drained = await self.wait_drained(RING_NP, edge, traffic, where)
        await fw.wait_records(RECORD_LIMIT)
        traffic.close()
        self.check_closed(traffic, f"after the drain (abort at {where})")
        status = self.scoreboard.matched_record(RING_NP, job.notes["seq"]).status
        if status != D.ST_ABORTED and len(traffic.bursts) != 8:
            raise AssertionError(f"{job.label}: status {status:#x} with "
                                 f"{len(traffic.bursts)} of 8 output bursts")
        return traffic, edge, drained

    async def abort_at(self, traffic, event, delay):
        """Writes CTRL with NP_ABORT, its setup phase `delay` cycles after
        `event` of the job; returns the edge that ends the access phase, in
        port monitor cycles."""
        env, fw = self.env, self.fw
        dut, monitor = env.dut, env.monitor
        value = ABORT_BIT[RING_NP] | (fw.ctrl & ENABLE_BIT[RING_HP])
        async with env.apb.lock:
            if not env.apb.host.idle:
                raise AssertionError("APB host busy before the abort")
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            if traffic.reference(event) is not None:
                raise AssertionError(f"{traffic.job.label}: {event} seen before the abort was "
                                     "prepared")
            start = monitor.cycle
            while True:
                await FallingEdge(dut.clk)
                cycle = traffic.reference(event)
                if cycle is not None and monitor.cycle >= cycle + delay:
                    break
                if monitor.cycle - start > RECORD_LIMIT:
                    raise AssertionError(f"{traffic.job.label}: {event} never seen")
            if monitor.cycle != cycle + delay:
                raise AssertionError(f"abort set up at cycle {monitor.cycle}, wanted "
                                     f"{cycle + delay}")

            # setup and access phases
            for name, level in zip(APB_INPUTS, (1, 0, 1, D.REG_CTRL, value, 0xF, 0)):
                getattr(dut, name).value = level
            await FallingEdge(dut.clk)
            dut.s_apb_penable.value = 1
            await RisingEdge(dut.clk)
            await ReadOnly()
            edge = monitor.cycle
            ready, error = int(dut.s_apb_pready.value), int(dut.s_apb_pslverr.value)
            await FallingEdge(dut.clk)
            for name in APB_INPUTS:
                getattr(dut, name).value = 0
        env.apb.history.append((edge, "write", D.REG_CTRL, value, 0xF, error))
        if (ready, error) != (1, 0):
            raise AssertionError(f"abort write: PREADY {ready}, PSLVERR {error}")
        return edge

    async def wait_drained(self, ring, edge, traffic, what):
        """Reads STATUS back to back until the drained bit; returns the
        cycle of the read that saw it."""
        fw, monitor = self.fw, self.env.monitor
        while True:
            cycle = monitor.cycle
            status = await fw.read_reg(D.REG_STATUS)
            if status & DRAINED_BIT[ring]:
                break
            if monitor.cycle - edge > DRAIN_LIMIT:
                raise AssertionError(f"abort at {what}: STATUS {status:#x}, not drained "
                                     f"{DRAIN_LIMIT} cycles after the abort; output bursts "
                                     f"{traffic.describe()}")
        if status & ABORTING_BIT[ring]:
            raise AssertionError(f"STATUS {status:#x}: aborting and drained together")
        self.check_closed(traffic, f"when NP_DRAINED was read ({what})")
        return cycle

    async def set_up_again(self, ring):
        fw = self.fw
        ctrl = await fw.read_reg(D.REG_CTRL)
        if ctrl & ENABLE_BIT[ring]:
            raise AssertionError(f"CTRL {ctrl:#x}: enable bit set after the drain")
        fw.ctrl &= ~ENABLE_BIT[ring]
        state = fw.rings[ring]
        ci = await fw.read_reg(RING_REG[ring] + OFF_CI)
        state.ci_seen = ci
        fw.resync_after_abort(ring, (state.pi - ci) % state.size)
        await fw.resize_ring(ring, state.size)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])


# ===========================================================================
# Watchdog sweep
# ===========================================================================
class UciWatchdogSweep(UciStopTest):
    """WDOG_UCI set so that the long job expires d cycles after its second
    output burst's AW handshake, d over two burst periods and a few cycles
    on each side. Acceptance is not seen at the ports, so d is counted from the
    payload read address, which follows acceptance by a fixed number of
    cycles. Each job completes ERR_WATCHDOG after every burst that it
    offered is finished, WDOG_EXP counts it, and a short job after it is
    the model's."""

    async def scenario(self):
        fw = self.fw
        await self.start_stop_test()
        second, period, last = await self.calibrate()
        margin = 4
        sweep = sweep_from_env("TB_WDOG_SWEEP", range(-margin, 2 * period + margin))
        if second + sweep.stop >= last:
            raise AssertionError(f"limits up to {second + sweep.stop - 1} reach the end of the "
                                 f"job ({last} cycles)")

        expiries = 0
        offered = collections.Counter()
        for delay in sweep:
            limit = second + delay
            self.logger.info(f"WDOG_UCI {limit}, d = {delay}")
            await fw.write_reg(D.REG_WDOG_UCI, limit)
            job = self.long_job(f"long UCI, WDOG_UCI {limit} (d = {delay})")
            traffic = self.traffic(job)
            await self.submit_uci(RING_NP, [job])
            entry = entry_of(self.env, job)
            entry.record = watchdog_failed(entry, engine=ENGINE_NONE, retried=0)
            await fw.wait_records(RECORD_LIMIT)
            traffic.close()
            self.check_closed(traffic, "at its record")
            offered[len(traffic.bursts)] += 1
            fw.model.expiry()
            expiries += 1
            count = await fw.read_reg(D.REG_WDOG_EXP)
            if count != expiries:
                raise AssertionError(f"{job.label}: WDOG_EXP {count}, expected {expiries}")

            await fw.write_reg(D.REG_WDOG_UCI, WDOG_UCI_RESET)
            await self.run_job(self.short_job(f"short UCI after WDOG_UCI {limit}"))

        await self.run_job(self.long_job("long UCI after the sweep"))
        await self.env.finish()
        self.finish_check()
        self.logger.info(f"WDOG_UCI {second + sweep.start} to {second + sweep.stop - 1}: jobs "
                         f"by output bursts offered {dict(sorted(offered.items()))}")


# ===========================================================================
# Write error sweep
# ===========================================================================
class UciWriteErrorSweep(UciStopTest):
    """A job of four 8-beat output bursts and a shorter one, whose second
    burst is answered SLVERR or DECERR, at each response latency of the
    sweep: it completes with ERR_WR_SLVERR or ERR_WR_DECERR after every
    burst it offered is finished, and a short job queued behind it is the
    model's."""

    async def scenario(self):
        fw = self.fw
        await self.start_stop_test()
        latencies = list(sweep_from_env("TB_WR_LATENCY", range(1, 61)))
        cases = [(latency, SLVERR if latency % 2 else DECERR) for latency in latencies]
        cases += [(latency, DECERR if latency % 2 else SLVERR) for latency in latencies
                  if DENSE_LATENCY[0] <= latency <= DENSE_LATENCY[1]]

        seen = collections.defaultdict(set)
        for number, (latency, response) in enumerate(cases):
            self.logger.info(f"response {response} on burst 1 at latency {latency}")
            self.writes.latency = latency
            extra = ERROR_EXTRA_BITS[number % len(ERROR_EXTRA_BITS)]
            job = self.place(self.uci_job(ERROR_A, 4096 + extra, ERROR_LOG2N,
                                          label=f"UCI E {4096 + extra}, response {response} on "
                                                f"burst 1, latency {latency}"))
            follower = self.short_job(f"short UCI behind latency {latency}")
            second = job.desc.out_addr + 8 * BEAT_BYTES
            self.writes.fail_burst(second, response)
            fw.model.memory.add_error(second, BEAT_BYTES, response)

            traffic = self.traffic(job)
            await self.submit_uci(RING_NP, [job, follower])
            wanted = D.ST_ERR_WR_SLVERR if response == SLVERR else D.ST_ERR_WR_DECERR
            if job.notes["predicted"].status != wanted:
                raise AssertionError(f"{job.label}: model status "
                                     f"{job.notes['predicted'].status:#x}")
            await fw.wait_records(RECORD_LIMIT)
            traffic.close()
            self.check_closed(traffic, "at its record")
            sizes = [burst.beats for burst in traffic.bursts]
            if len(sizes) < 2 or traffic.bursts[1].address != second or sizes[:2] != [8, 8]:
                raise AssertionError(f"{job.label}: output bursts {traffic.describe()}")
            failed = traffic.bursts[1]
            seen[failed.b_cycle - failed.w_cycles[-1]].add(len(sizes))

        await self.run_job(self.long_job("long UCI after the sweep"))
        await self.env.finish()
        self.finish_check()
        self.logger.info("error response latency from the last beat, with the output bursts "
                         f"offered: {dict(sorted((k, sorted(v)) for k, v in seen.items()))}")


@cocotb.test()
async def uci_abort_sweep(dut):
    await run(UciAbortSweep)


@cocotb.test()
async def uci_watchdog_sweep(dut):
    await run(UciWatchdogSweep)


@cocotb.test()
async def uci_write_error_sweep(dut):
    await run(UciWriteErrorSweep)
