# ---------------------------------------------------------------------------
# env.py : top-level environment, base test and cycle watchdog
# ---------------------------------------------------------------------------
import logging
import os
import random
import warnings
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from pyuvm import uvm_env, uvm_root, uvm_test

from tmg_model.layout import RING_HP, RING_NP

from .apb_agent import ApbAgent
from .axi_memory import AxiMemory
from . import coverage
from .coverage import FunctionalCoverage
from .defs import D
from .engine_probes import CommitWatch
from .firmware import OFF_CI, RING_REG, Firmware
from .jobs import JobFactory
from .layout_check import check_layouts
from .port_monitor import PortMonitor
from .scoreboard import Scoreboard

CLOCK_PS = 2034
RESET_CYCLES = 6
QUIET_CYCLES = 200

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")


# ===========================================================================
# Watchdog
# ===========================================================================
class CycleWatchdog:
    """Fails the running test once it has taken `limit` clock cycles."""

    def __init__(self, dut, limit, name, describe=None):
        self.dut = dut
        self.limit = limit
        self.name = name
        self.describe = describe
        self.cycles = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        clock_edge = RisingEdge(self.dut.clk)
        while self.cycles < self.limit:
            await clock_edge
            self.cycles += 1
        state = f"; {self.describe()}" if self.describe else ""
        raise AssertionError(f"{self.name}: cycle watchdog expired after {self.limit} cycles{state}")


# ===========================================================================
# Environment
# ===========================================================================
class TopEnv(uvm_env):

    def build_phase(self):
        self.apb = ApbAgent("apb", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.coverage = FunctionalCoverage("coverage", self)
        self.firmware = Firmware("firmware", self)

    def connect_phase(self):
        self.scoreboard.records_ap.connect(self.coverage.analysis_export)

    def setup(self, dut, seed):
        """Creates the bus models; called at the start of the run phase."""
        check_layouts()
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        dut.rst_n.value = 0
        self._drive_idle_inputs()
        # the bus models announce themselves at INFO on every test
        for name in (f"cocotb.{dut._name}.m_axi", "cocotb.apb_host.s_apb"):
            logger = logging.getLogger(name)
            logger.setLevel(logging.WARNING)
            if not logger.filters:
                logger.addFilter(lambda record: record.levelno >= logging.WARNING)
        self.monitor = PortMonitor(dut)
        self.memory = AxiMemory(dut, random.Random(self.rng.getrandbits(32)))
        self.apb.attach(dut, self.monitor, random.Random(self.rng.getrandbits(32)))
        self.scoreboard.attach(self.monitor, self.apb)
        self.jobs = JobFactory(np.random.default_rng(self.rng.getrandbits(32)))
        self.firmware.attach(self)

    def _drive_idle_inputs(self):
        dut = self.dut
        for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr",
                     "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot"):
            getattr(dut, name).value = 0

    async def start(self, internal_probes=True):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self.monitor.run())
        self.commits = None
        if internal_probes:
            self.commits = CommitWatch(self.dut, self.monitor, self.scoreboard,
                                       self.coverage.sample_commit)
        await self.reset()
        self.consumer = cocotb.start_soon(self.firmware.consumer())

    async def reset(self, cycles=RESET_CYCLES):
        """Holds rst_n low for `cycles` rising edges.

        rst_n changes on the falling edge, so no checker samples it in the
        same time step as the clock edge that the reset acts on.
        """
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    async def finish(self, limit_cycles=None):
        firmware = self.firmware
        await firmware.wait_records(limit_cycles)
        await self.cycles(QUIET_CYCLES)
        if firmware.consumed != self.scoreboard.completed:
            raise AssertionError(f"{self.scoreboard.completed - firmware.consumed} records written "
                                 "after the last expected one")
        if self.monitor.reads_outstanding or self.monitor.writes_outstanding:
            raise AssertionError("AXI traffic left after the last record")
        if self.commits is not None:
            self.commits.check()
        await self.check_idle_registers()

    async def check_idle_registers(self):
        firmware = self.firmware
        for ring in (RING_HP, RING_NP):
            state = firmware.rings[ring]
            if not state.size:
                continue
            ci = await firmware.read_reg(RING_REG[ring] + OFF_CI)
            if ci != state.pi:
                raise AssertionError(f"ring {ring}: CI {ci} after every record, PI {state.pi}")
        cq_pi = await firmware.read_reg(D.REG_CQ_PI)
        if cq_pi != self.scoreboard.completed % firmware.cq_size:
            raise AssertionError(f"CQ_PI {cq_pi}, {self.scoreboard.completed} records written")
        status = await firmware.read_reg(D.REG_STATUS)
        busy = ((1 << D.STAT_HP_BUSY_BIT) | (1 << D.STAT_NP_BUSY_BIT) | (1 << D.STAT_CQ_FULL_BIT)
                | (1 << D.STAT_HALTED_BIT) | (1 << D.STAT_FATAL_BIT))
        if status & busy:
            raise AssertionError(f"STATUS {status:#x} with every record consumed")
        internal = await firmware.read_reg(D.REG_INTERNAL_ERR)
        if internal != firmware.model.internal_errors:
            raise AssertionError(f"INTERNAL_ERR {internal}, model {firmware.model.internal_errors}")

    def state(self):
        """One line on what the test still waits for, for a watchdog expiry."""
        board = self.scoreboard
        waiting = []
        for ring, name in ((RING_HP, "HP"), (RING_NP, "NP")):
            if board.expected[ring]:
                entry = board.expected[ring][0]
                label = getattr(entry.job, "label", "")
                waiting.append(f"{name} waits for seq {entry.seq} ({label}), "
                               f"{len(board.expected[ring])} pending")
        waiting.append(f"{board.completed} records written, {self.firmware.consumed} consumed, "
                       f"{self.monitor.reads_outstanding} reads and "
                       f"{self.monitor.writes_outstanding} writes in flight")
        return "; ".join(waiting)

    def summary(self, log):
        board = self.scoreboard
        log(f"records matched: HP {len(board.matched[RING_HP])}, NP {len(board.matched[RING_NP])}; "
            f"frames checked against py3gpp: {self.jobs.py3gpp_frames}; most reads in flight: "
            f"{self.monitor.max_reads}; poller reads inside the phase window: "
            f"{board.poll_windows}; interrupts serviced: {self.firmware.irq_services}")


# ===========================================================================
# Base test
# ===========================================================================
class TopTest(uvm_test):
    """Clock, reset, firmware set-up, a scenario and the end-of-test checks."""

    max_cycles = 100_000
    backpressure = 0.0
    # signals inside the top, which a synthesized netlist does not keep
    internal_probes = True
    read_latency = (1, 4)
    write_latency = (0, 2)

    def build_phase(self):
        self.env = TopEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + _stable_hash(type(self).__name__)
        self.env.setup(dut, seed)
        self.env.memory.set_backpressure(self.backpressure, self.read_latency, self.write_latency)
        self.watchdog = CycleWatchdog(dut, self.max_cycles, type(self).__name__, self.env.state)
        await self.env.start(self.internal_probes)
        await self.scenario()
        self.env.summary(self.logger.info)
        self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    def report_phase(self):
        self.env.coverage.report(self.logger.info)
        self.env.coverage.export(Path(os.environ.get("RUN_DIR", ".")) / "coverage_top.yml")

    @property
    def fw(self):
        return self.env.firmware

    @property
    def jobs(self):
        return self.env.jobs


def _stable_hash(text):
    value = 0
    for character in text:
        value = (value * 131 + ord(character)) % 1_000_003
    return value


async def run(test_class):
    try:
        await uvm_root().run_test(test_class)
    finally:
        coverage.finish_test()
