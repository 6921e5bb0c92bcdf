# ---------------------------------------------------------------------------
# test_top_scl_edges.py : one-cycle resets and SCL expiries between jobs
# ---------------------------------------------------------------------------
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb import error_regs
from tb.defs import D
from tb.engine_probes import DEAD_PATH, SCL_INSTANCES, EngineProbe, find_handle
from tb.env import TopTest, run
from test_top_false import ends_at, four_rntis, search
from test_top_watchdog import entry_of, watchdog_failed
from tmg_model.layout import ENGINE_SCL, RING_HP, RING_NP, ST_NOT_FOUND

LIST_8 = 3
APB_INPUTS = ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
              "s_apb_pstrb", "s_apb_pprot")
RECORD_LIMIT = 60_000
NOISE_DB = -2.0
WDOG_SCL_RESET = 0x02000

# (K, E, log2 N) of the noise candidates of each reset round
NOISE_SHAPES = ((64, 216, 8), (48, 108, 7), (100, 432, 9), (64, 864, 9))
# (access, register, value) in the first cycle after each reset
FIRST_ACCESSES = (("read", D.REG_ID, None), ("write", D.REG_WDOG_SCL, 0x0ABCD),
                  ("read", D.REG_STATUS, None), ("write", D.REG_IRQ_ENABLE, 0x41))

# short jobs between the long ones, (K, E, list log2)
SHORT_SHAPES = ((36, 64, 0), (40, 72, 1), (48, 96, 0), (56, 64, 1))
WDOG_STEP = 12
WDOG_LIMITS = tuple(range(100, 489, WDOG_STEP))
# short jobs run beside limits from here up, at least this far above their longest decode
SHORT_FLOOR = 170
SHORT_MARGIN = 20


def dead_marks(dut):
    """Dead marks of each SCL engine's list as bit counts."""
    counts = []
    for instance in SCL_INSTANCES:
        handle = find_handle(dut, (instance,) + DEAD_PATH)
        if handle is None:
            raise AssertionError(f"no dead marks at {instance}.{'.'.join(DEAD_PATH)}")
        value = handle.value
        counts.append(bin(int(value)).count("1") if value.is_resolvable else None)
    return counts


async def one_edge_reset(env, access, address, value):
    """rst_n low for exactly one rising edge, with an APB access whose setup
    phase is the cycle in which rst_n rises. Returns (PREADY, PSLVERR,
    PRDATA) of the access phase."""
    dut, apb = env.dut, env.apb
    async with apb.lock:
        if not apb.host.idle:
            raise AssertionError("APB host busy before the reset")
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        write = access == "write"
        for name, level in zip(APB_INPUTS, (1, 0, int(write), address, value or 0,
                                            0xF if write else 0, 0)):
            getattr(dut, name).value = level
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        sampled = tuple(int(signal.value) if signal.value.is_resolvable else None
                        for signal in (dut.s_apb_pready, dut.s_apb_pslverr, dut.s_apb_prdata))
        await FallingEdge(dut.clk)
        for name in APB_INPUTS:
            getattr(dut, name).value = 0
    apb.history.append((env.monitor.cycle, access, address,
                        value if write else sampled[2], 0xF if write else 0, sampled[1]))
    return sampled


async def expiry_stamps(env, stamps):
    """Port monitor cycles of SCL0's watchdog expiries, from the scheduler."""
    pulse = env.dut.u_bsched.scl_wdog_pulse
    while True:
        await RisingEdge(env.dut.clk)
        value = pulse.value
        if value.is_resolvable and int(value) & 1:
            stamps.append(env.monitor.cycle)


# ===========================================================================
# One-cycle reset after dead paths
# ===========================================================================
class OneCycleResetAfterDeadPaths(TopTest):
    """Noise-only DCI candidates at L = 8, chosen with the model so that every
    path dies, are decoded on both SCL engines, and with the block idle and
    dead marks in both lists rst_n is low for exactly one rising edge. An
    APB read or write has its setup phase in the cycle in which rst_n rises.
    Four such rounds, then noise-free jobs on both engines against the
    model."""

    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        dut = env.dut
        error_regs.install(fw)
        probe = EngineProbe(dut, env.monitor)

        for round_number, ((K, E, log2n), (access, address, value)) in enumerate(
                zip(NOISE_SHAPES, FIRST_ACCESSES)):
            await fw.setup(hp_size=8, np_size=4, cq_size=16)
            candidates = []
            for index in range(2):
                job, result = search(
                    lambda: jobs.noise(K, E, NOISE_DB, log2n=log2n, list_log2=LIST_8,
                                       rntis=four_rntis(jobs),
                                       label=f"noise K{K} E{E} L8, round {round_number}"),
                    lambda job, result: ends_at(result, "kill"),
                    f"noise candidate K {K} E {E} whose paths all die")
                candidates.append(job)
            taken = len(probe.scl_jobs)
            await fw.submit(RING_HP, candidates)
            for job in candidates:
                record = job.notes["predicted"]
                if record.status != ST_NOT_FOUND or record.engine != ENGINE_SCL:
                    raise AssertionError(f"{job.label}: model status {record.status:#x}, "
                                         f"engine {record.engine}")
            await fw.wait_records(RECORD_LIMIT)
            engines = sorted(run.engine for run in probe.scl_jobs[taken:])
            if engines != [0, 1]:
                raise AssertionError(f"round {round_number}: SCL engines {engines} took the "
                                     "two candidates, one each expected")
            await env.cycles(20)
            marks = dead_marks(dut)
            if None in marks or 0 in marks:
                raise AssertionError(f"round {round_number}: dead marks {marks} in the lists "
                                     "before the reset")

            fw.mode = "off"
            ready, error, data = await one_edge_reset(env, access, address, value)
            self.logger.info(f"round {round_number}: reset of one edge with dead marks "
                             f"{marks}; first {access} of {address:#05x} gives PREADY {ready}, "
                             f"PSLVERR {error}, PRDATA {data}")
            env.scoreboard.clear_expectations()
            env.scoreboard.reset_state()
            fw.model.reset()
            if (ready, error) != (1, 0):
                raise AssertionError(f"first {access} after the reset: PREADY {ready}, "
                                     f"PSLVERR {error}")
            if access == "read" and data != fw.model.apb_read(address)[0]:
                raise AssertionError(f"register {address:#05x} reads {data} in the first cycle "
                                     f"after reset, expected {fw.model.apb_read(address)[0]:#x}")
            if access == "write":
                fw.model.apb_write(address, value)
            for register in (D.REG_STATUS, D.REG_CTRL, D.REG_SCL_EN, D.REG_WDOG_SCL,
                             D.REG_IRQ_ENABLE, D.REG_WDOG_EXP, D.REG_HP_CI, D.REG_CQ_PI):
                seen = await fw.read_reg(register)
                if seen != fw.model.apb_read(register)[0]:
                    raise AssertionError(f"register {register:#05x} reads {seen:#x} after the "
                                         f"reset, expected {fw.model.apb_read(register)[0]:#x}")
            if env.monitor.reads_outstanding or env.monitor.writes_outstanding:
                raise AssertionError("AXI traffic after the reset before any ring was set up")
            fw.mode = "both"

        # normal jobs on both engines
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        taken = len(probe.scl_jobs)
        await fw.submit(RING_HP, [jobs.dci(164, 864, log2n=9, list_log2=LIST_8),
                                  jobs.dci(164, 864, log2n=9, list_log2=LIST_8),
                                  jobs.dci(64, 216, list_log2=2, es_n0_db=1.0),
                                  jobs.noise(64, 216, NOISE_DB, list_log2=LIST_8)])
        await fw.submit(RING_NP, [jobs.pbch(list_log2=LIST_8)])
        await env.finish()
        engines = {run.engine for run in probe.scl_jobs[taken:]}
        if engines != {0, 1}:
            raise AssertionError(f"normal jobs after the resets ran on SCL engines {engines}")


# ===========================================================================
# SCL expiry, then the next job
# ===========================================================================
class SclExpiryThenNext(TopTest):
    """SCL1 disabled, and for each WDOG_SCL from 100 to 500 cycles long SCL
    jobs (N = 512, K = 164, L = 8, BP off) queued back to back, and from 170
    up queued with short ones. Each long job expires in mid-decode, is
    retried from memory and expires again, so it completes ERR_WATCHDOG
    with RETRIED, and the job behind it starts on SCL0 while the list of
    the expired job may still be running. Every other record is the
    model's. The short jobs' decode time is measured first under the reset
    limit, and the floor must lie above it."""

    max_cycles = 1_500_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        rng = env.rng
        error_regs.install(fw)
        await fw.setup(hp_size=16, np_size=4, cq_size=32)
        probe = EngineProbe(env.dut, env.monitor)
        stamps = []
        cocotb.start_soon(expiry_stamps(env, stamps))
        await fw.write_reg(D.REG_SCL_EN, 0x1)

        # short decode times under the reset limit
        taken = len(probe.scl_jobs)
        await fw.submit(RING_HP, [jobs.dci(K, E, log2n=6, list_log2=list_log2)
                                  for K, E, list_log2 in SHORT_SHAPES])
        await fw.wait_records(RECORD_LIMIT)
        longest = max(run.result - run.accepted for run in probe.scl_jobs[taken:])
        if longest + SHORT_MARGIN > SHORT_FLOOR:
            raise AssertionError(f"short SCL jobs take up to {longest} cycles, too close to the "
                                 f"floor of {SHORT_FLOOR}")

        expiries = 0
        batches = 0
        for base in WDOG_LIMITS:
            limit = base + rng.randrange(WDOG_STEP)
            await fw.write_reg(D.REG_WDOG_SCL, limit)
            batch = []
            for _ in range(2 if limit >= SHORT_FLOOR else 3):
                batch.append(jobs.dci(164, 864, log2n=9, list_log2=LIST_8,
                                      label=f"long DCI, WDOG_SCL {limit}"))
                if limit < SHORT_FLOOR:
                    continue
                for _ in range(1 + rng.randrange(3)):
                    K, E, list_log2 = SHORT_SHAPES[rng.randrange(len(SHORT_SHAPES))]
                    batch.append(jobs.dci(K, E, log2n=6, list_log2=list_log2,
                                          label=f"short DCI K{K} E{E}, WDOG_SCL {limit}"))
            taken = len(probe.scl_jobs)
            expired = len(stamps)
            await fw.submit(RING_HP, batch)
            longs = [job for job in batch if job.desc.K == 164]
            for job in longs:
                entry = entry_of(env, job)
                entry.record = watchdog_failed(entry)
            await fw.wait_records(RECORD_LIMIT)

            runs = probe.scl_jobs[taken:]
            if len(runs) != len(batch) + len(longs) or any(run.engine != 0 for run in runs):
                raise AssertionError(f"WDOG_SCL {limit}: {len(runs)} SCL acceptances on engines "
                                     f"{sorted({run.engine for run in runs})} for {len(batch)} "
                                     f"jobs, {len(longs)} of them retried, all on SCL0")
            if len(stamps) - expired != 2 * len(longs):
                raise AssertionError(f"WDOG_SCL {limit}: {len(stamps) - expired} expiries "
                                     f"on SCL0, {2 * len(longs)} expected")
            expiries += 2 * len(longs)
            batches += 1
            fw.model.expiry(2 * len(longs))
            count = await fw.read_reg(D.REG_WDOG_EXP)
            if count != expiries:
                raise AssertionError(f"WDOG_SCL {limit}: WDOG_EXP {count}, expected {expiries}")

        await fw.write_reg(D.REG_WDOG_SCL, WDOG_SCL_RESET)
        await fw.write_reg(D.REG_SCL_EN, 0x3)
        await fw.submit(RING_HP, [jobs.dci(164, 864, log2n=9, list_log2=LIST_8),
                                  jobs.dci(64, 216, list_log2=2)])
        await fw.submit(RING_NP, [jobs.pbch(list_log2=LIST_8)])
        await env.finish()
        self.logger.info(f"{batches} limits from {WDOG_LIMITS[0]} to "
                         f"{WDOG_LIMITS[-1] + WDOG_STEP - 1}, {expiries} SCL expiries; short jobs "
                         f"decode in up to {longest} cycles")


@cocotb.test()
async def one_cycle_reset_after_dead_paths(dut):
    await run(OneCycleResetAfterDeadPaths)


@cocotb.test()
async def scl_expiry_then_next(dut):
    await run(SclExpiryThenNext)
